bubup-LSU interface specification
=================================

The block sits between a two-thread core (dispatch and ROB), a data TLB and an
L1 data cache with an L2 behind it. It takes up to two memory ops per thread per
cycle, executes loads out of order, returns load values and store completions to
the ROB, and writes committed stores to the cache in order per thread. This
document gives everything that is seen at the ports and registers. The types
named below are those of ``blsu_pkg``.

Clock and reset
---------------

There is one clock, ``clk_i``, at 400 MHz, and one asynchronous active-low reset,
``rst_ni``, whose deassertion is synchronous to the clock. Every transfer below
happens on a rising edge of ``clk_i`` with its valid (or credit) high.

While ``rst_ni`` is low:

* every valid output is low (``load_wb_valid_o``, ``complete_valid_o``,
  ``replay_valid_o``, ``tlb_req_valid_o``, ``cache_rd_valid_o``,
  ``cache_wr_valid_o``, ``miss_valid_o``, ``csr_rvalid_o``), every credit in
  ``credit_o`` is low, ``inval_ready_o`` and ``atomic_busy_o`` are low,
* every input is ignored, so no port accepts a transfer.

Reset clears every LQ, SQ, CSB and MSHR entry, every wait state, every
in-flight pipe op, the registers (to the reset values of the register table)
and the counters. Data arrays are not cleared. Committed stores still in the
CSB are discarded, so a reset of the block alone loses them, and the core must
be reset with it. The cache's miss handling must be reset with the block, because
the block allocates the MSHRs and a fill done from before the reset could name
an index that has been allocated again. The TLB need not be reset with the
block: a wake-up that arrives during reset or after it is ignored, and so is a
cache or TLB answer to a request made before it.

The first cycle after reset is the first rising edge with ``rst_ni`` high. In
that cycle the credits show an empty block in shared mode (every "can take one"
and "can take two" high), so dispatch is accepted, and late operands, commits,
register accesses and invalidations are accepted as well.

Ports
-----

Widths are those of the package parameters: 2 threads, 2 dispatch lanes and 2
commit lanes per thread, 2 load pipes, 2 late-operand ports, 3 TLB ports.

Dispatch and allocation
~~~~~~~~~~~~~~~~~~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``dispatch_valid_i``   in     [thread][lane] valid
``dispatch_op_i``      in     [thread][lane] ``dispatch_op_t``: ROB ID, op class, AMO function,
                              fence pred and succ (bits 3 to 0: I, O, R, W, as in the RISC-V
                              FENCE encoding), size, sign, aq, rl, PC, 12-bit immediate, base
                              operand with valid, store data with valid
``credit_o``           out    [thread] ``credit_t``: LQ can take one, LQ can take two,
                              SQ can take one, SQ can take two
``dispatch_tag_o``     out    [thread][lane] ``alloc_tag_t``: queue (0 LQ, 1 SQ), index,
                              generation
=====================  =====  ===============================================================

Loads take an LQ entry. Stores, LR, SC, AMOs, FENCE and FENCE.TSO take an SQ
entry. The credits are registered and never depend on the dispatch lanes in the
same cycle. A thread may present:

* lane 0 alone when the credit for its queue says "can take one",
* lanes 0 and 1 together when the credits cover both (two loads need LQ "can
  take two", a load and a store need both "can take one", two stores need SQ
  "can take two").

Lane 1 is never valid without lane 0. Within a thread lane 0 is older. An op
presented without a covering credit is a protocol error. A lane of a thread
whose ``flush_valid_i`` is high in the same cycle is not accepted.

``dispatch_tag_o`` is valid in the same cycle as the lane. It names the entry
and its generation, which toggles on every allocation of that entry. The core
keeps the tag for late operands and commits.

A thread holding fewer entries than its reserve (16 LQ, 12 SQ) in shared mode
always gets its credit for one more entry within two cycles of the free that
took it below. Above the reserve a thread borrows from the pool (32 LQ, 24 SQ
entries) while pool entries are free, except that a thread held back on misses
borrows an LQ pool entry only while more than 16 are free (see Partition
modes). In strict mode each thread
has a fixed half (32 LQ, 24 SQ entries). A full queue lowers only its own thread's credits.
While a mode change is pending every credit is low.

Base operand and store data may come with dispatch (``base_valid``,
``data_valid``) or later on the late-operand ports. A load or an LR takes no
store data and a fence takes no operand, so their valid bits are ignored.

Late operands
~~~~~~~~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``operand_valid_i``    in     [port] valid, no backpressure
``operand_i``          in     [port] ``operand_t``: allocation tag, thread, kind (base or store
                              data), 64-bit value
=====================  =====  ===============================================================

An operand is written into its entry in the cycle it is presented when the tag's
entry is live with the same generation and thread and still lacks that operand.
Otherwise it is dropped and counted in the thread's dropped-operand counter. A
value in flight across a flush therefore never reaches another op or the other
thread, under one rule for the core: an operand of an op that a flush killed
must be presented no later than 32 cycles (the operand drain limit) after the
flush. The block keeps a killed entry that still lacks an operand out of
allocation for those 32 cycles. The two ports never name the same entry and kind
in one cycle.

Load writeback
~~~~~~~~~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``load_wb_valid_o``    out    [pipe] valid, no backpressure
``load_wb_o``          out    [pipe] ``load_wb_t``: thread, ROB ID, LQ index, data, cause,
                              value (tval)
=====================  =====  ===============================================================

A load is written back exactly once per allocation, on either pipe, unless a
flush kills it first. A load split in two halves (see Exceptions) is written
back on pipe 0, and pipe 1 writes nothing back in that cycle. Data is the loaded value sign- or zero-extended to 64 bits
as ``sign`` and ``size`` say. On an exception ``cause`` is not ``ExcNone``,
``tval`` holds the faulting virtual address, and ``data`` is zero.

Store and atomic completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``complete_valid_o``   out    [thread] valid, no backpressure
``complete_o``         out    [thread] ``completion_t``: ROB ID, SQ index, data, cause, tval
=====================  =====  ===============================================================

Every SQ op completes exactly once per allocation unless a flush kills it
first. Data is zero for stores and fences, the old memory value for an AMO, the
loaded value for LR, and 0 (success) or 1 (failure) for SC. A word-sized AMO or
LR returns its word sign-extended to 64 bits, whatever sign says. A store
completes when its address is translated without a fault and its data is
present, and never before the cycle after its violation search (S3), so the ROB
never commits a store before a replay request that the store causes. A fence
completes when the ROB head names it, and a FENCE with W in its predecessor set
and R in its successor set only once every older store of its thread has been
written to the cache.

Replay request
~~~~~~~~~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``replay_valid_o``     out    [thread] valid, no backpressure
``replay_o``           out    [thread] ``replay_req_t``: ROB ID, reason (violation, snoop)
=====================  =====  ===============================================================

A replay request names the oldest op that the ROB must flush and fetch again.
When several causes meet in one cycle for one thread, the oldest is sent. The
ROB acts on a request presented in cycle X from cycle X+1. It commits nothing
that the request names from X+1 on, ignores a request for an op it has already
committed, and ignores a request whose op a flush of the same thread killed in
cycle X or earlier. It answers with an ordinary flush, and the block frees
entries only on that flush.

A store-load violation is found in the store's S3 cycle s, the cycle after its
address is written into the SQ. The request names the oldest load of the
store's thread that is younger than the store, overlaps it in at least one
byte, was written back without an exception by cycle s-1, and did not take its
data from an SQ store younger than the resolving store. It is presented in s+1,
the earliest cycle of the store's completion, so the ROB never commits that
load first. Each resolving store gets its own request, so stores resolving in
consecutive cycles give requests in consecutive cycles. The block drops a
request whose load a flush of the thread kills in s or s+1. With each
violation request it presents, the block trains its store-set predictor and
counts a store-load violation.

A snoop request names a load that was written back and not committed when its
line was invalidated, evicted or written by the other thread (see
Invalidation). It is presented in the cycle after the notice and counted as a
snoop replay.

When a violation request and a snoop request of one thread fall in the same
cycle, the one naming the older load is sent and the other is dropped. The
flush that answers the sent request kills the other load too. Neither request
can name a load that commits in the request cycle, so the ROB never ignores
the sent request for that reason.

Commit, ROB head and flush
~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``commit_valid_i``     in     [thread][lane] valid
``commit_tag_i``       in     [thread][lane] allocation tag of the committed op
``rob_head_valid_i``   in     [thread] ``rob_head_i`` names an op (one not committed before this cycle)
``rob_head_i``         in     [thread] ROB ID of the oldest op not committed before this cycle
``flush_valid_i``      in     [thread] valid
``flush_rob_id_i``     in     [thread] ROB ID of the oldest op to kill
``atomic_busy_o``      out    [thread] an AMO, LR or SC has started its access
=====================  =====  ===============================================================

The ROB commits in program order, lane 0 older than lane 1, up to two ops per
thread per cycle. It commits a load only after its writeback and an SQ op only
after its completion, each presented in an earlier cycle, and never an op with an
exception. A committed load frees its LQ entry. A committed store stays in the SQ
until it moves to its thread's CSB and is written to the cache exactly once. A
committed fence frees its entry.

A flush kills every uncommitted op of the thread whose ROB ID is at or after
``flush_rob_id_i``: its LQ and SQ entries, its ops in the pipes and its wait
states. Committed stores, CSB entries and MSHRs are never flushed. ROB IDs are
compared with a wrap bit, so two live IDs of one thread are less than 128 apart.

``atomic_busy_o`` is asserted from the cycle of the first cache access of an
AMO, LR or SC through the cycle in which the block receives its commit, and it
falls in the cycle after the commit. It stays high over misses and retried
reads. While it is asserted the ROB must not flush
that op, and the ROB commits a completed atomic before it takes an interrupt, so
an interrupt lands before or after the atomic and never between its write and
its commit.

TLB
~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``tlb_req_valid_o``    out    [port] valid (0, 1 load pipes, 2 store-address pipe)
``tlb_req_o``          out    [port] ``tlb_req_t``: thread, virtual address, access
                              (load or store/AMO)
``tlb_resp_i``         in     [port] ``tlb_resp_t``: status (hit, miss, page fault, access
                              fault), 48-bit physical address, walk tag
``tlb_wake_i``         in     [thread] mask of the thread's walk tags that finished
=====================  =====  ===============================================================

A split load sends both of its TLB requests in one cycle, the first half on
port 0 and the second half on port 1. A split store sends one request per pass
on port 2. The TLB answers every request in the next cycle, with no backpressure. A miss
gives a walk tag of the request's thread (4 per thread). The TLB sets that tag's
bit in ``tlb_wake_i`` for one cycle when the walk finishes, in the cycle of the
miss answer or later, and the block then repeats the request. A wake-up is never
lost, whichever cycle of the pipe the waiting op is in.

Cache read
~~~~~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``cache_rd_valid_o``   out    [pipe] valid
``cache_rd_o``         out    [pipe] ``cache_rd_req_t``: thread, physical address,
                              need-writable
``cache_rd_resp_i``    in     [pipe] ``cache_rd_resp_t``: status (hit, miss, busy), writable,
                              the 8-byte word at PA[47:3]
=====================  =====  ===============================================================

The cache answers every read in the next cycle, with no backpressure. The two
reads of one cycle are always on different banks (PA[5:3]). Busy means a bank
conflict with a write or a fill inside the cache, and the block tries again.
The cache must keep two rules on busy answers:

* In shared mode a fill never makes a read busy, and a line write makes busy
  only reads of the thread that wrote it, in the cycle of the write and on a
  bank whose bytes its mask sets. In strict mode a fill may make a read busy
  only in the cycle of the fill (``fill_valid_i``) and only on a bank that the
  fill writes. Both belong to the owner of the cycle there.
* Of the reads of one thread to one 8-byte word, at most two in a row are
  answered busy. The next read of that word by that thread after two busy
  answers is answered hit or miss.

These rules assume a cache with a write port per bank apart from its two read
ports, so that a fill is written into its banks without refusing a read. A cache
with one port per bank would have to put off a fill beside a stream of hits on
its banks, and the interface gives no bound on the time from a miss request to
its fill done.

A read with need-writable set (atomics only) answers miss unless the line is
writable.

Cache write
~~~~~~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``cache_wr_valid_o``   out    valid
``cache_wr_o``         out    ``cache_wr_req_t``: thread, line address (PA[47:6]), 64 bytes,
                              64-bit byte mask
``cache_wr_resp_i``    in     ``write_status_e``: done or not writable, in the next cycle
=====================  =====  ===============================================================

A write merges the masked bytes into the line when the line is present and
writable and answers done. A write in the cycle in which an invalidation of its
line is accepted is either ordered before the invalidation and answered done,
or answered not writable. The order is free, and the block handles both. A line
never has two writers in one cycle. A write to a line that is absent or not
writable changes nothing and answers not writable, and the block takes an MSHR for ownership and writes again after the
fill. A read and a write to one line in the same cycle return the data from
before the write.

Miss request and fill
~~~~~~~~~~~~~~~~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``miss_valid_o``       out    valid, held with its content until ready (in strict mode until
                              the end of the slot, see below)
``miss_o``             out    ``miss_req_t``: MSHR index, line address, thread, kind (read or
                              ownership)
``miss_ready_i``       in     ready
``fill_valid_i``       in     fill done, no backpressure
``fill_mshr_i``        in     MSHR index of the fill
=====================  =====  ===============================================================

The block allocates the cache's 16 MSHRs. An index has at most one request
outstanding. In shared mode a request is held until ready. In strict mode each
slot of the owner presents its oldest pending request that no claim of the
other thread holds, so a request that is not accepted is withdrawn when the
slot ends and presented again in a later slot of the owner. A request for a
line that the other thread's atomic claims (see Atomics) is not presented while
the claim stands, and the owner's requests for other lines are presented past
it. The held request keeps its MSHR under the owner's quota. In strict mode
``miss_ready_i`` answers the request of its own cycle, which is the owner's, and
must not depend on the other thread's requests. The cache must therefore decide
ready in the cycle of the request. The cache presents fill done for an index only after its request
was accepted, exactly once, and the line's data is visible to reads from the
next cycle. After an ownership fill the line is writable, also when the line
was present but not writable before the request. A read request for a line that
is already present completes with fill done and leaves the line as it is. A
fill done for an index that the block does not hold (after a reset) is
ignored.

Invalidation
~~~~~~~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``inval_valid_i``      in     valid, held with its content until ready (in strict mode until
                              the end of the slot, see below)
``inval_ready_o``      out    ready, may depend on ``inval_i`` of the same cycle
``inval_i``            in     ``inval_t``: line address, kind (L2 invalidation or L1
                              eviction)
=====================  =====  ===============================================================

The cache reports every line that leaves it, by an L2 invalidation or by its own
eviction, because a silently evicted line would escape snoop replay. The line is
gone from the cache from the cycle after the notice is accepted. Ready is low in
reset, for a notice on the line of an atomic's read-write window or on a line
that an LR holds (see Atomics), and, for a notice of the line of a CSB head
that waits on a fill, from the cycle of that fill done until the head has
presented its retried write. The hold lasts at most 4 cycles after the fill,
or after the other thread's atomic window on the line closes when that window
holds the retried write, whichever is later, so in strict mode at most 11
cycles after the fill. Notices of
other lines are accepted during the CSB's hold. The CSB cannot tell a read fill
from an ownership fill, so the hold follows every fill it waits on. An atomic
that waits on an ownership fill holds ready low for a notice of its line from
the cycle of that fill done until it has presented its retried read, and when both threads' atomics
wait on one fill, until both have. In shared mode the read comes 3 cycles
after the fill when no other atomic is in the block, and otherwise waits until
that atomic has finished, so this hold is not bound to 4 cycles. In strict
mode the read comes 4 to 11 cycles after the fill, in the thread's next read
slot (see Atomics), whatever the other thread does. ``atomic_busy_o`` of the
waiting thread is high over the hold.

A head load that waits on a fill holds ready low for a notice of its line, and
of both its lines when it crosses a line and keeps neither half. The head load
is the load that ``rob_head_i`` names in the cycle before the fill done f. Its
retry is its first pick after f. Ready is low for the line from f through the
cycle after the retry's P3 cycle, and through f+32 at the latest. When the
retry is answered busy, the load's next pick is the retry, and the hold and its
limit start again from the cycle after the busy answer. The retry of a split
load is answered busy when either half is. When the first half waits on a
miss, a free MSHR or a store while the second half is answered busy, the next
pick comes when that wait ends, and a fill done that ends it starts the hold
again. If the wait outlasts the restarted hold's limit, a notice can take the
busy half's line in between, and a later retry may miss on that line. A start of the hold
wins over an end in the same cycle. A flush of the load ends the hold in the
next cycle, or one cycle later when it falls in the cycle of the fill done.
When the fill done falls in the cycle of the load's own miss answer, the hold
starts one cycle later. Notices of other lines are accepted during this hold.

In the cycle of a fill done, ready is also low for a notice of the filled line.

A notice accepted in cycle c (``inval_valid_i`` and ``inval_ready_o`` high)
acts on the loads of its line in both threads. The two kinds act alike. A CSB
write of one thread acts in the same way on the other thread's loads of the
written line, in cycle c of its done answer. A write answered not writable has
no effect. What happens to a load of the line depends on where it is in c:

==================================  ==============================================
Load in cycle c                     Effect
==================================  ==============================================
not picked, P0 or P1                none (its cache read comes after the change)
P2 or P3                            cancelled, not written back, picked again
written back, not committed         named by a replay request in c+1
committed in c or c+1               keeps its value and is not named
ROB head of its thread in c         keeps its value in P2, P3 and after writeback
==================================  ==============================================

The request of a thread names the oldest load marked in c that is not
committed in c+1, so a commit in c+1 does not hide a younger marked load. A
flush in c+1 that kills the named load drops the request. Notices in
consecutive cycles give requests in consecutive cycles, each for its own
notice.

In strict mode the cache presents a notice only in slots of the thread whose
ways hold its line (see Partition modes). A notice that is not accepted by the
end of its slot is withdrawn and presented again in that thread's next slot, so
one thread's notices never wait behind the other thread's. A CSB head and a
head load wait only on lines of their own thread's ways, and the CSB's hold, the
head-load hold and the atomics unit's window, fill and LR/SC holds each hold
back only notices of their own lines, so no hold delays a notice of the other
thread's lines while the lines stay in their threads' ways. The head-load hold
holds a notice only in a slot of the head's own thread. It starts with a fill
done of its own thread and ends with its own load's retry, so its length
depends only on that thread's traffic.

``inval_ready_o`` can depend on the line on ``inval_i``, on ``fill_valid_i`` and
on ``fill_mshr_i`` within the cycle. The cache must therefore present
``inval_valid_i``, ``inval_i``, ``fill_valid_i`` and ``fill_mshr_i`` without
looking at ``inval_ready_o`` of the same cycle, or they form a loop.

Registers
~~~~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``csr_valid_i``        in     access valid, one per cycle, no backpressure
``csr_write_i``        in     1 write, 0 read
``csr_addr_i``         in     12-bit byte address, 8-byte aligned
``csr_wdata_i``        in     write data
``csr_rvalid_o``       out    read data valid, in the cycle after a read
``csr_rdata_o``        out    read data
=====================  =====  ===============================================================

Status
~~~~~~

=====================  =====  ===============================================================
Port                   Dir    Content
=====================  =====  ===============================================================
``status_o``           out    [thread] ``status_t``: LQ, SQ, CSB, MSHR and waiting-load
                              (replay) occupancy, quiet
``slot_o``             out    ``slot_t``: strict, owner of the cycle
=====================  =====  ===============================================================

Occupancy counts the thread's held entries, including entries in the operand
drain hold. Status counts a committed load through the cycle after its commit,
and a committed fence or atomic through the second cycle after it. Quiet is
high when every count of the thread is zero. Status is registered.

``slot_o`` is registered and valid in the cycle it names. ``strict`` is the
active mode (MODE bit 0), and ``owner`` is the thread that owns the cycle while
``strict`` is high. In shared mode ``owner`` has no meaning.

Register map
------------

Registers are 64 bits wide. Unmapped addresses read as zero and ignore writes.
Read-only fields ignore writes.

======  ================  ======  ========  =============================================
Offset  Name              Bits    Reset     Meaning
======  ================  ======  ========  =============================================
0x000   MODE              0       0         strict mode; a write requests the mode, a read
                                            returns the active mode
\                         1       0         pending (read-only): a mode change waits
0x008   MSHR_QUOTA        4:0     12        thread 0 MSHR quota in shared mode, 1 to 15
\                         12:8    12        thread 1 MSHR quota in shared mode, 1 to 15
0x010   REPLAY_CAP        6:0     8         thread 0 replay cap, 1 to 64
\                         14:8    8         thread 1 replay cap, 1 to 64
0x018   PREDICTOR         0       1         store-set predictor enable
\                         1       0         write 1 to clear the predictor, reads 0
\                         63:32   0         clear interval in cycles, 0 never
0x100   T0_COUNTERS       \       0         thread 0 counters, 14 registers at 8-byte
                                            steps, read-only, a write clears one
0x180   T1_COUNTERS       \       0         thread 1 counters, same layout
======  ================  ======  ========  =============================================

A written quota or cap outside its range is clamped to the nearest limit. The
quota limit of 15 keeps at least one MSHR for the other thread. In the reduced
build the MSHR_QUOTA fields are bits 2:0 and 10:8, reset to 3 and take 1 to 3,
and the REPLAY_CAP fields are bits 3:0 and 11:8 and take 1 to 8. A clear
written to PREDICTOR bit 1 in the cycle of a violation request also drops that
request's training. Counters are 32 bits and wrap. An event in the cycle
of a write that clears its counter, or in the cycle before it, may or may not
be counted. Counter offsets within a thread's block:

======  ====================================================================
Offset  Counts
======  ====================================================================
0x00    loads written back without an exception
0x08    completions of plain stores presented, faulting ones included
0x10    loads written back with forwarded data
0x18    load waits on a TLB miss
0x20    load waits on a cache miss
0x28    load waits for an MSHR within quota
0x30    load waits for forwarded store data
0x38    load waits on a partial overlap
0x40    load waits on a busy cache bank
0x48    store-load violations
0x50    snoop replays
0x58    cycles in which an LQ or SQ "can take one" credit is low
0x60    dropped late operands
0x68    load waits on a predicted store
======  ====================================================================

Mode changes take effect only when the block is empty. A write to MODE that
changes the mode sets pending and lowers every credit. In the first cycle in
which both threads are quiet, the new mode becomes active and pending clears.
The strict-mode slot counter restarts then, with thread 0 owning the next cycle.
A write that requests the active mode clears a pending change. A MODE write in
the cycle in which a pending change takes effect is taken after the change.

Quota and cap writes take effect from the next cycle. A thread above a new quota
allocates no MSHR until it falls below, and a thread above a new cap gets no
first-time picks until it falls below. Held entries are never taken back. The
cap counts a thread's loads that are in a load pipe or wait on an event, not
woken loads that await their replay pick.

Timing at the ports
-------------------

================================================  =========================================
Event                                             Timing
================================================  =========================================
Load base presented (dispatch or late port)       cycle t
Load value on ``load_wb_o``, cache hit            t+4
Load value on ``load_wb_o``, full forward         t+4
Split load value, both halves hit                 t+4
Load value, PC hit in the SSIT, no store to wait  t+4
TLB request of that load                          t+2
Cache read of that load                           t+3
Cache read of that load, strict mode              t+4
Load value on ``load_wb_o``, cache hit, strict    t+5
Store base presented                              cycle s
Store TLB request                                 s+2
Earliest store completion (data present)          no earlier than s+5
Split store completion                            after the S3 of its second pass
Replay request caused by that store               no earlier than s+5
Snoop replay request, notice accepted in cycle c  c+1
Credit after the free that enabled it             within 2 cycles
Register read data                                cycle after the read
================================================  =========================================

The four-cycle load-to-use counts from the cycle the address operand is
presented to the cycle the value is on the writeback port. It holds when the
load is picked at once, which needs the pipe free of older ready loads and the
thread below its replay cap. Unresolved older store addresses do not delay it.
A load whose PC hits the store-set predictor's SSIT has the same timing when
its set names no store, or names an older store whose S3 cycle comes before the
load's P2 cycle (t+3 for a load picked at once). When the named store's S3 comes
in the load's P2 cycle or later, the load waits, and its value is on the
writeback port no earlier than four cycles after that store's S3 cycle.

In strict mode the load-to-use is five cycles, because the load reads the cache
two cycles after its TLB request (see Partition modes). It needs in addition
that t+2 is a slot of the load's thread. Otherwise the load is picked one
cycle later and every step after the pick moves with it. A store's TLB request
is likewise in s+2 only when s+2 is its thread's slot.

Load values and ordering
------------------------

A load of thread t returns, for each of its bytes, the value of the youngest
older store of thread t to that byte, or the value in memory when no older store
of thread t that is not yet in the cache writes it. No forwarding crosses
threads. When the youngest older overlapping store holds only some of the load's
bytes, the load waits until that store has been written to the cache, and then
reads memory. An AMO or SC is never a forwarding source (see Atomics for the
load that waits on one).

Each thread's stores reach the cache in program order, each exactly once.
Committed stores of one thread that fall in the same line may merge into one
line write. A split store whose two halves fall in one line is written in
exactly one line write, whose byte mask holds both halves. Between the threads the write port alternates, and a thread with a
ready write is granted within two cycles in shared mode.

Loads of one thread keep load-load order towards other harts: a load that has
executed and is not committed when its line is invalidated, evicted or written
by the other thread is replayed, except the thread's ROB head (``rob_head_i``
in the notice cycle, before that cycle's commits), which keeps its value.

The two halves of a split load are separate accesses, each performed at its
own read. A crossing load can therefore return one half from before a store of
another hart and the other half from after it.

The ROB head stands in for the oldest uncommitted memory op of the thread. It
is exempt only while no older op of another kind is uncommitted. That is
enough for progress, because the ops older than the oldest memory op commit
without the block, so that op becomes the head and from then on keeps its
value against any stream of notices. The exact oldest memory op would need the
commit state of every SQ op and an age search over both queues in the notice
cycle, and the pipes could not tell it from their own ROB IDs.

A head load that misses keeps no value to protect, but the head-load hold (see
Invalidation) keeps its line in the cache from the fill done to its retry, so
no stream of notices can make the retry miss. The retry of a head load reads
the cache 3 cycles after the fill done in shared mode when it is picked at once,
and 4 cycles after it in strict mode. A retry that hits writes back in the next
cycle, so the head load writes back 4 (shared) or 5 (strict) cycles after the
fill done. A retry answered busy on a half while no half waits on anything
else writes back 6 cycles after the busy answer in strict mode. A head load that misses therefore reaches its value at its
first retry that is not answered busy and does not miss in the TLB, provided
that the retry reads within the hold. In strict mode it always does, whatever
the other thread does.

In strict mode the retry can still miss when the other thread also loads or
stores the line. A fill of the other thread for the line between the fill done
f and the retry's read in f+4 (in f+1 or f+3, the other thread's slots) moves
the line to the other thread's ways without a notice (see Partition modes).
This is the coupling of threads that share a line in strict mode, which the
partition leaves in place. The block could avoid it only by holding back the
other thread's miss requests for the line, and that would make the other
thread's timing depend on this thread's traffic. The strict-mode bound is
therefore counted from the head load's last fill. The head load writes back 5
cycles after the first fill done of its own thread for its line that no fill of
the other thread for that line follows before f+4. For a crossing load this is
the fill of the line it waits on last, and no fill of the other thread for its
other line, unless that half is kept, may come between its last pass and f+4.
Each fill of the other thread costs the head load one more pass, and the other
thread can miss on the line again after every round, so a head load on a line
that the other thread also fills has no cycle bound in strict mode (see the
known issues).

In shared mode
the held head load goes ahead of every other load on both load pipes until its
retry is picked (see Partition modes). Counted from the fill done f, or from the
cycle after a busy answer that leaves no half waiting on anything else, the
retry is picked by f+2, by f+3 when the other
thread's head load is retried in the same cycle, and one cycle later for each
held pick cycle of the atomics unit in between. The head load then writes back
by f+6 plus those held cycles, and its retry reads within the hold unless the
other thread's atomics hold more than 27 pick cycles after f. The cache answers
at most two retries of one load busy in a row (see Cache read), so in both modes
the head load reads at its third retry at the latest.

A split head load keeps the value of a half that has it while the other half
waits. A half is kept only from a pass whose P3 cycle finds the load at the
head and in which neither half is cancelled by a notice or by a write of the
other thread. On later passes the kept half is still translated, and its fault
or TLB miss is taken in the order given for split loads (see Meeting
requests). It still reads the cache, but the answer is not used and it makes no
miss request. A notice of the kept half's line in that wait therefore has no
effect on the load, and the head-load hold holds it only when it is also the
other half's line.

When a crossing head load misses on both lines it waits on one fill at a time.
A retry after a fill that reads within the hold keeps the half on the filled
line. The load reaches its value at the first retry after the fill of the line
it waits on last, with the same conditions as above (not busy, no TLB miss,
read within the hold). In strict mode that retry comes in the same cycles as
for a load on one line.

For a notice accepted in cycle c, the exempt op is the one that ``rob_head_i``
names in c, at every stage of the load (P2, P3, the strict-mode hold stage and
after writeback). An op that is the head in c stays the head of c when it
commits in c, whatever its kind. So when an ALU op is the head in c and commits
in c, a load right behind it that reads the noticed line in c, or was written
back before c, is cancelled or named like any other load, though it is the head
from c+1.

FENCE with W before and R after orders the
thread's stores before its later loads. Other fences and FENCE.TSO need no
action, because stores drain in order and loads behave as if performed at
commit.

Atomics
-------

AMO, LR and SC run at the ROB head, once every older store of the thread has
been written to the cache. The read-write window of an AMO or a successful SC
runs from its cache read through the cycle in which its write is granted, and
that of an LR or a failed SC from its cache read through the next cycle. While
a window is open ``inval_ready_o`` is low for a notice on the window's line,
and no write of the other thread to that line is granted. Notices on other
lines are not held by the window.

Each thread has one reservation, a valid bit and a line. An LR that hits sets
it on its line, and these clear it:

* an SC of the thread, whether it succeeds or fails,
* a notice accepted on the line, or a write of the other thread to the line
  answered done,
* a mode switch, in the cycle the new mode takes effect, for both threads,
  because the cache may drop lines at the switch without a notice.

No flush clears a reservation. A trap, an interrupt, a replay and a mispredict
all leave it as it was, also when the flushed ops are the only uncommitted ops
of the thread. The flush port does not tell a trap from a replay, and a replay
that cleared the reservation could make an LR/SC loop fail on every pass.
Software that switches context clears the reservation with an SC, as the
RISC-V privileged architecture expects. A flush cannot kill an LR that has set
the reservation, because the LR is busy from its read to its commit.

An SC can read more than once, after a busy answer, a miss for ownership or a
write answered not writable. Every one of its reads checks the reservation in
the cycle after the read. If the reservation does not hold the SC's line, the
SC fails there, returns 1 and writes nothing. If it does and the read hits,
the check clears it, and the SC writes its operand and returns 0 once its
write is answered done. After a busy or miss answer the reservation stays and
the SC reads again. An SC whose write is answered not writable fails on its
next read. A clear wins over a set in the same cycle.

In shared mode the block runs one atomic access at a time and alternates
between the threads when both offer one. In strict mode each thread's atomics
run apart from the other thread's. An atomic of thread t reads the cache only
in a slot n with n mod 8 equal to t, where slot 0 is the first cycle in which
``slot_o.strict`` is high and thread 0 owns the even slots. It starts four
cycles before that slot when its op is at the head, its address pass has
finished (the cycle after its S3) and the thread has no other access in flight,
and its held pick lies three cycles before the read. Its write goes out only in
slot 4 of the frame for thread 0 and slot 7 for thread 1 (n mod 8). An AMO or a
successful SC completes two cycles after its write is granted, so a thread's
atomics complete only in its own slots.

In strict mode an atomic also claims its line, so that the other thread's fills
cannot move the line out of its ways between its reads, its ownership fills and
its write. The claim starts in the cycle after the op's first read that is not
made again for the other thread (below), whether that read hits or misses. A
first read that the cache answers busy withdraws the claim in its answer cycle,
and the next read starts it again. The claim ends after the cycle in which the
op's write is answered done, or after the completion cycle of an LR or a failed
SC. A write answered not writable does not end it. While the claim stands, the
block presents no miss request of the other thread for the claimed line,
whether it comes from a load, the CSB or an atomic (see Miss request and fill).

The claim counts at most 32 cycles. The count stops in these cycles, because
their length does not depend on the op:

* from the cycle after the op's ownership request is given an MSHR through
  the cycle of its fill done, which covers the L2's refusals and latency,
* from the cycle after that fill through the op's retried read,
* from an answer busy of the op's own read through its next read.

An op claims once, so an op whose count has reached 32 goes on without a
claim. When each of its ownership requests is given an MSHR at once, an op
that misses counts 7 cycles for thread 0 and 9 for thread 1 from its first
read to its write answer, and each write answered not writable adds 6 and 8,
so an op that misses and then has its write refused twice
completes within its claim whatever the L2's ownership latency.
The other thread's requests for the line wait per op for at most 32 cycles
plus the op's paused cycles, so their wait grows with the L2's ownership
latency and refusals, and strict mode needs no bound on either for such an op to
complete. The count does not stop while the ownership request waits for an
MSHR under its thread's quota.

A read whose line lies in the other thread's open window or claim is made again
in the thread's next read slot, so the two threads' windows never overlap on one
line and two claims never stand on one line. Such a read opens no window. Apart from these cases and from
ownership fills of the other thread on the line (which move it between the
threads' ways), all of which need a line that both threads use, a thread's
atomics start, read, write, complete, claim and hold notices in the same cycles
whether or not the other thread runs atomics. The claim starts and ends with
the claiming thread's own op, fills and busy answers, so only the other
thread's requests for the claimed line wait. A held request keeps its MSHR,
so the other thread's misses to other lines can wait longer for a free MSHR
under the quota.

A load whose youngest older overlapping op of its thread is an AMO or SC waits
until that op has committed. It wakes in the cycle after the commit and then
reads memory. An LR is never a forwarding source and never makes a load
wait.

LR/SC forward progress follows the constrained LR/SC loop of the RISC-V
specification. After an LR that reads in cycle R and hits, ``inval_ready_o`` is
low for a notice on the LR's line from R+2 until the thread's next AMO, LR or
SC reads, the reservation is cleared, or the end of R+33, whichever comes
first. The hold lasts at most 32 cycles, and notices on other lines are not
held by it. A notice therefore never fails an SC that reads by R+33. The core
must bring the SC to its read within this bound for the loop to make progress,
and an SC that reads later can fail under steady notice traffic. The window and
this hold compare the line on ``inval_i`` whether or not ``inval_valid_i`` is
high, so ready can also be low with no notice presented.

Exceptions
----------

Faults are precise. A faulting op makes no memory access and reports its cause
and value on its writeback or completion port, and the ROB takes it at the head.

==========================  =====  ============================================
Cause                       Code   When
==========================  =====  ============================================
load address misaligned     4      LR not aligned to its size
load access fault           5      TLB access fault on a load or LR
store/AMO misaligned        6      SC or AMO not aligned to its size
store/AMO access fault      7      TLB access fault on a store, SC or AMO
load page fault             13     TLB page fault on a load or LR
store/AMO page fault        15     TLB page fault on a store, SC or AMO
==========================  =====  ============================================

``tval`` is the virtual address of the access. A plain load or store that
crosses an 8-byte boundary is split in two aligned halves, each translated on
its own. A fault on the second half reports the second half's address, which is
the first byte of the next 8-byte word. When both halves fault, the first half's
fault is reported, also when it is found only after a TLB walk of the first
half. A fault on either half makes no cache access for either
half, and the op does not forward or search for violations. An access that is
misaligned within one 8-byte word is not split and executes normally.

A split load takes both load pipes in one pick and is written back once, with
the two halves merged. It waits on a TLB miss, a cache miss or a store of either
half and runs both halves again. A split store resolves its halves in two
store-address passes and completes after the S3 of the second pass. Forwarding,
the violation search and snoop replay apply to each half.

Meeting requests
----------------

Where requests meet on one entry, address or resource in one cycle, the outcome
is as follows. Where the table says the order is free, a test must accept either
outcome.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests in one cycle
     - Outcome
   * - Dispatch, commit, replay request and flush of one thread
     - The flush kills the thread's ops at or after its ROB ID. The dispatch
       lanes of that thread are not accepted. The commits name older ops and
       take effect. A replay request presented in that cycle for a killed op is
       ignored by the ROB, and the block drops any pending request that the
       flush kills.
   * - Flush and a writeback or completion of an op it kills
     - A load is not written back in the cycle of the flush or later. A store
       or fence completion can still be presented in the cycle of the flush,
       and the ROB ignores it. None is presented after that cycle.
   * - Flush of one thread and traffic of the other
     - The other thread is not affected. Its dispatch, commits, completions and
       CSB drain go on in the same cycles as without the flush.
   * - Invalidation accepted in cycle c, load on that line in P0 or P1
     - The load reads the cache after the line is gone and misses. No replay.
   * - Invalidation accepted in cycle c, load on that line in P2 or P3
     - The load is cancelled before writeback and picked again, unless it is
       the ROB head of its thread in c.
   * - Invalidation accepted in cycle c, load written back and not committed
     - A replay request naming the oldest such load of the thread is presented
       in c+1, unless the load is the ROB head of its thread in c.
   * - Invalidation accepted in cycle c, load committing in c or c+1
     - The load keeps its value and is not named. If an older marked load
       commits in c+1, the request names the oldest marked load that does not.
   * - CSB write of one thread answered done in cycle c, load of the other
       thread on that line
     - As for an invalidation accepted in c. The writing thread's own loads
       are not affected.
   * - Invalidation accepted in cycle c and a flush in c or c+1 that kills the
       load to be named
     - No request is presented for that load.
   * - Snoop request and violation request of one thread in one cycle
     - The request naming the older load is sent. The other is dropped,
       because the answering flush kills its load as well.
   * - Store address resolving (S3 in cycle s), younger same-thread overlapping
       load in P0, P1, P2 or P3
     - The load's P3 search is in s or later and sees the store's address. It
       forwards or waits. No request.
   * - Store address resolving (S3 in cycle s), younger same-thread overlapping
       load written back in s-1 or earlier, that did not take its data from an
       SQ store younger than the resolving store
     - A violation: a replay request naming the oldest such load is presented in
       s+1, in the same cycle as the store's completion at the earliest. Data
       from the CSB or the cache counts as older.
   * - Stores of one thread resolving in s and s+1, each with violating loads
     - One request in s+1 and one in s+2, each naming its own store's oldest
       violating load.
   * - Store address resolving in s and a flush in s or s+1 that kills the named
       load
     - No request is presented.
   * - Fill done in cycle f, load on that line reading the cache in f
     - The read misses. The load allocates an MSHR again, its request is
       served like any other, and its fill done leaves the line as it is. The
       load is then read again.
   * - Fill done in cycle f for the MSHR a load joins in P3 in f
     - The load is ready again at once.
   * - Store data written in cycle d for the forwarding source of a load in
       P3 in d
     - The load is ready again at once. Picked at once, it is written back in
       d+4 in shared mode, and in strict mode in d+5 when d+2 is a slot of its
       thread and in d+6 otherwise.
   * - Store data written in cycle d for the forwarding source of one half of
       a split load in P3 in d
     - As for a single load when the load waits on that half (see the
       split-load wait order below). It is written back in d+4 (strict mode
       d+5 or d+6, as for a single load) only when the other half does not
       wait on that pass.
   * - Cache read and cache write on one line
     - The read returns the data from before the write. The writing CSB entry is
       still visible to the load's forwarding search.
   * - Two loads missing on one line (both pipes), with or without a CSB write
       miss on that line
     - One MSHR, one miss request. Every waiter wakes on its fill done. With the
       write miss the request is for ownership.
   * - A CSB write miss on a line whose read miss is already in the table
     - A load's miss reaches the table in P3, the cycle after its cache read. A
       CSB write miss reaches it in the cycle after the not-writable answer,
       two cycles after the write. The write joins the entry. If the read
       request is neither accepted nor on the port in that cycle (in strict
       mode also after it was withdrawn at the end of a slot), it becomes an
       ownership request. If it is accepted or on the port, the write waits for
       the read fill, is refused again and then requests ownership, so the line
       takes two requests in turn but never two entries at once.
   * - Late operand and a flush that kills its entry
     - The operand is dropped and counted.
   * - Late operand with the tag of a freed and reallocated entry
     - Cannot match within the operand drain limit of 32 cycles. After that the
       core must not present it.
   * - Two late operands for different entries
     - Both are written.
   * - Mode write during traffic
     - Pending is set and every credit falls. In-flight ops finish. The mode
       changes in the first cycle in which both threads are quiet.
   * - Quota or cap write during traffic
     - Takes effect from the next cycle for new MSHRs or new first-time picks.
   * - Register write and read of one register in consecutive cycles
     - The read returns the written value.
   * - Atomic read-write window (see Atomics) and a store of the other thread
       to that line
     - The other thread's write is held until the window closes.
   * - Atomic read-write window and an invalidation
     - ``inval_ready_o`` is low during the window for a notice on the
       window's line, which is accepted after the window. A notice on another
       line is accepted at once.
   * - An SC and an invalidation of its reserved line accepted before the SC's
       read
     - The SC fails and writes nothing.
   * - Strict mode, atomic reads of both threads on one line in one frame
     - Thread 0's read in slot 0 comes first and claims the line. Thread 1's
       read in slot 1 meets thread 0's window or claim and is made again in
       its next frame. Thread 0's read makes no new claim when its op has
       claimed already, and it is made again itself when thread 1's claim
       from an earlier frame still stands.
   * - Strict mode, an atomic's claim and a miss request of the other thread
       for the same line (load, CSB or atomic)
     - The request is not presented until the claim has ended. The other
       thread's requests for other lines are presented as usual.
   * - Strict mode, an atomic's claim and a fill of a request for the same
       line that the other thread made before the claim
     - Not held. The fill can move the line out of the atomic's ways, and
       the atomic's next read misses or its write is answered not writable.
       It asks for ownership again within its claim.
   * - An atomic's write answered done and the other thread's reservation on
       that line
     - The reservation is cleared.
   * - Both threads requesting the write port
     - Shared mode: the thread not granted last time wins. Strict mode: the
       owner of the cycle's slot.
   * - Two completions of one thread ready in one cycle
     - The older is presented first, the other in a later cycle. The order
       between threads is free.
   * - Miss request held and a fill done
     - Independent. A fill done never names a request that is still held.
   * - Split load, one half or both miss in the TLB or fault
     - Neither half reads the cache. The load takes the first of these in
       order: the first half's fault, the first half's TLB miss, the second
       half's fault, the second half's TLB miss. A fault is written back at
       once. A TLB miss makes the load wait for that half's walk, and both
       halves run again, so a first half that faults once walked is reported
       ahead of a fault of the second half.
   * - Split load, both halves translated, one half waits (cache miss, busy
       bank, store data, partial overlap) and the other could write back
     - The load is not written back. It waits for the first half's event when
       that half waits, otherwise for the second half's, and both halves run
       again.
   * - Split load with its halves on one line, both missing
     - One MSHR, one miss request, as for two loads on one line.
   * - Invalidation or the other thread's write on the line of either half
       of a split load
     - As for a load on that line. The load is cancelled in P2 or P3, or
       named by a replay request once written back.
   * - Split store resolving (S3 of its second pass in cycle s), younger
       same-thread load overlapping either half
     - As for a store resolving in s. Each half of a split load is compared
       with each half of the store, and a load half is not a violation when
       its bytes came from an SQ store younger than the resolving store.
   * - Split store faulting on its second pass after the first was written
     - The store completes with the fault and the next word's address. It never
       forwards, searches for violations or trains the predictor.

Partition modes
---------------

Shared mode is the reset mode. Each thread has its reserve, the rest of each
queue is pooled, the MSHR quotas come from the register, and the pipes and the
write port serve the oldest or the alternating thread.

On the load pipes a thread on misses gives way in shared mode. Whether a thread
is on misses follows its rate of new misses. Each thread has a score from 0 to
256. Every P3 outcome of a first-time load of the thread takes 1 away (replays
are not counted). A load that waits on an MSHR that no load of the thread has
waited on since that MSHR's last fill adds 128, whether it is picked for the
first time or replayed, unless its line is the line of the thread's last counted
miss. Loads that join a miss already counted add nothing, and a load told that
no MSHR is free adds nothing until its replay is granted one. The thread is on
misses while its score is above 128. A thread on misses stays on
misses while one of its loads waits for a fill or for a free MSHR, or went to a
miss in the last 16 cycles. A thread with at most one new miss in every 128
first-time loads is therefore never on misses.

While exactly one thread is on misses, that thread's loads are picked only in
slots the other thread's loads cannot take, except for owed picks. Each thread
has a count of the cycles since its last fair pick, which is a load-pipe pick or
its own atomic's held cycle. The count restarts after a fair pick and otherwise
rises by 1 per cycle up to 15. At 15 the thread on misses is owed a pick and
goes ahead of the other thread on pipe 0 in every cycle until it picks, so an
owed pick that falls in the other thread's held cycle comes one cycle later. An
owed pick of a crossing load takes both pipes and adds 1 to the thread's debt,
a count of owed picks already taken (at most 3). While the debt is above 0, a
count of 15 in a cycle without a pick takes 1 from the debt and restarts the
count instead of owing a pick. Other fair picks restart the count and leave the
debt as it is. The count and the debt run in every cycle and are not cleared
when the thread goes on or off misses.

In shared mode a head load in its hold (see Invalidation) goes ahead of every
other load on both pipes, whatever the miss state of either thread, from the
second cycle after the fill done until its retry is picked. After a busy answer
that restarts the hold while the first half waits, the head goes ahead from its
first cycle of being ready again. An owed pick that
meets the other thread's head load on pipe 0 comes one cycle later. A retry of
the thread on misses that takes pipe 0 from a load of the other thread while no
pick is owed stands for the next owed pick, and for the next two when it
crosses its word. It adds as many to the debt and, unlike other fair picks,
does not restart the count.

From the second cycle after a load of the other thread has a P3 outcome of a
busy read, the thread on misses gets only its owed picks for 127 cycles. A
cache that never answers busy never starts the count. Since a fill never makes
a read busy in shared mode, the count follows only busy answers for the other
thread's own line writes. The limit applies only to a thread whose yield bit is set
(exactly one thread on misses), and only in cycles after one in which the other
thread had a ready load.

The thread on misses borrows an LQ pool entry only while more than 16 pool
entries are free, so it holds at most 32 LQ entries beside an idle partner.
Entries it already holds above its reserve are kept until freed. The rule
follows the miss state of the cycle before, and the LQ cap applies to the credits from the cycle
after that. When both threads are on misses the pipes serve the oldest load and
the pool is shared as usual.

An atomic's access holds the pick cycle two cycles (strict mode three) before
its cache read. Pipe 0 picks no load in that cycle, and pipe 1 picks no load on
the atomic's bank and no crossing load. The held cycle counts as a load-pipe
pick of the atomic's thread. Each thread has a hold budget that counts up by 1
per cycle to 32, and each held cycle of the thread's own atomics takes 16 from
it (not below 0). In shared mode an atomic whose bank has a ready load of the
other thread starts only on a full budget of its own thread. The start of an
atomic with the fill it waits on or during its fill hold, and the start of an SC
during its thread's LR/SC hold, are never held back. An LR is held back like an
AMO. The guarantees are:

====================================  ==================================================
Thread                                Guarantee
====================================  ==================================================
On misses                             An owed pick as the count gives it, so at most
                                      15 cycles without a fair pick (16 when the
                                      other thread's held cycle or head-load retry
                                      falls on the owed cycle), and 16 more for each
                                      owed pick the debt holds, in cycles with a
                                      load that could be picked
Not on misses                         Every load-pipe slot its loads can take, less at
                                      most one pick in every 16 cycles on average (two
                                      together for a crossing load, and a head-load
                                      retry of the thread on misses counted as one),
                                      every pick of a head-load retry that finds the
                                      debt of the thread on misses at 3 (two for a
                                      crossing load), the pipe 0 slot of every held
                                      atomic cycle (on the bank of the other thread's
                                      atomic at most one of its held cycles in 16
                                      cycles on average), and in shared mode the reads
                                      that its own line writes make busy.
                                      It keeps at least 16 free LQ
                                      pool entries whenever the thread on misses borrows
====================================  ==================================================

Counted over whole periods of 16 cycles with a load that could be picked, the
thread on misses gets at least one pick per period. An owed crossing pick counts
as two, and its second pick stands for the period after it, in which the debt
is above 0, also when that period opens a count. An unowed head-load retry of
the thread stands in the same way for the period its debt adds.

A pick is seen as the load's TLB request on its pipe in the next cycle.

In strict mode each cycle belongs to one thread: even slots to thread 0 and odd
slots to thread 1, counted from the cycle after the mode took effect. Every TLB
request, cache read, cache write and miss request of a cycle belongs to that
cycle's owner, the accesses of atomics included. An atomic reads the cache only
in every fourth slot of its thread (see Atomics). The pickers of all three pipes
pick in the cycle before a slot of the picked thread, so that the TLB request
(P1 of a load, S1 of a store) falls in that slot. A load holds its TLB answer for
one cycle and reads the cache two cycles after its TLB request, again in its
own slot. P3 follows in the next cycle. The threads never share a port in one
cycle. The queues and the CSB split in fixed halves and each thread has 8 MSHRs.

Thread 1's completion cycles then depend only on its own traffic, provided that
the TLB, the cache and the L2 do not couple the threads. In strict mode the
cache learns the owner of each cycle from ``slot_o`` and must:

* write a thread's fills into the array, and present their fill done, only in
  cycles that the thread owns
* present a notice only in cycles owned by the thread whose ways hold its line
* split its ways in two halves, one per thread, so that one thread's fills
  never evict the other thread's lines
* look up a read or a write only in the ways of its request's thread, and place
  a fill in the ways of its miss request's thread
* drop every line that sits outside the ways of the thread whose miss brought
  it in, when strict mode takes effect
* answer reads and writes with fixed latencies, whatever the other thread does

The cache learns the thread of every access from the request itself
(``thread`` of ``cache_rd_o``, ``cache_wr_o`` and ``miss_o``), which in strict
mode is the cycle's owner, and keeps with each line the thread whose miss
brought it in. It learns the change of mode from ``slot_o.strict``. In the first
cycle with ``slot_o.strict`` high the block holds no op, so the lines it drops
then need no notice. A cache may instead hide such lines from every strict-mode
lookup.

A line sits in the ways of one thread at a time. A fill of one thread for a
line held in the other thread's ways moves it, and since the line stays in the
cache and keeps its data, the move needs no notice. A thread's hits and misses
in strict mode then depend only on its own accesses and on the lines it held
when the mode took effect. Threads that share a line in strict mode are coupled
through it.

Because a read and a write of one cycle both belong to the owner, the cache may
let them delay each other (a busy read answer, for example) without coupling
the threads. The same holds for a fill and a read of one cycle. The TLB and the
L2 must answer one thread independently of the other thread's traffic.

The rules above that name a load's pipe stage apply in strict mode with the
cache read one cycle after P2. An invalidation accepted in cycle c makes a load
that reads the cache after c miss, and cancels a load that read the cache in c
or earlier and is not yet written back.

Build status
------------

Every feature of this text is built. Review findings that are not yet fixed
are listed with the known issues of the README.

