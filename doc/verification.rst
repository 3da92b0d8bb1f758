bubup-LSU verification
======================

The block is verified at its top level by one SystemVerilog testbench and a
transaction-level reference model in C. Both are written from the interface
specification alone. The testbench plays the core, the data TLB and the L1
data cache with its L2, checks every port rule it can observe, and hands each
committed op to the reference model in program order, which gives the expected
load value, completion and exception. Where the design and the specification
disagree, the specification decides.

Testbench
---------

``tb_top`` holds the clock, the reset and one ``blsu_top``. Everything else is
a plain class in ``tb_pkg``, driven from one cycle loop:

* At the falling edge the models compute the inputs of the cycle from the
  registered outputs (credits, status) and from what they saw in the cycle
  before, and drive them.
* 200 ps later, with the outputs settled, every output of the cycle is
  sampled and checked. The models record what was transferred.
* An asynchronous reset is asserted 100 ps after the falling edge, before the
  sample, and released at a falling edge.

A single seeded generator feeds every random choice, so a run repeats exactly
from its seed. Rates and latencies are knobs. A test sets them, and any knob
can be overridden on the command line (``+knob_fill_max=80``) to reduce a
failing run. ``+verbose=1`` prints every dispatch, operand, writeback,
completion, commit, flush and cache event with its cycle.

Core model
~~~~~~~~~~

Each thread runs a program, a list of ops with their virtual address, size,
sign, store data and fence sets. It dispatches in order, up to two ops a cycle
within the credits and the lane rules, with random stalls. The base operand
and the store data come with dispatch or on a late-operand port after a random
delay. The two late ports are shared by both threads and never carry the same
entry and kind in one cycle. Operands an op does not use (store data of a
load, both of a fence) are presented valid, as a core marks ``x0``.

ROB IDs carry the wrap bit, start from a random value after reset and may skip
IDs between memory ops, as non-memory ops would. Two live IDs of a thread stay
less than 128 apart. The ROB head is the oldest uncommitted op. The ROB
commits in order, up to two ops a thread and cycle, only ops written back or
completed in an earlier cycle, with random delays.

Flushes:

* mispredict, from a random uncommitted op, and interrupt, from the head
* exception, taken at the head, where the model checks cause and value, and
  the thread flushes from the op and goes on after it
* replay, acted on in the cycle after the request unless the op was committed
  or killed
* directed, from a chosen op a fixed number of cycles after its dispatch, with
  commit of that op and younger held until the flush, as behind a mispredict
* directed interrupt, from the head a fixed number of cycles after a chosen op
  is dispatched, optionally with dispatch held afterwards until the test lets
  the thread go on

In a share of flush cycles the thread also presents its next ops on the
dispatch lanes, within the credits. They must not be accepted, so they are
forgotten, and an entry taken by one would show up as a writeback or
completion for an entry no live op holds, or as a thread that never goes
quiet. After a flush the thread dispatches again from the flushed op, and the
ROB tail goes back to its ID. A late operand of a killed op is still sent, at a random
cycle up to the operand drain limit (or at a fixed delay, ``+knob_stale_delay``),
by a knob-controlled share of killed ops.
Each one must be dropped, and the per-thread count of these is compared with
the dropped-operand counter at the end of the test.

Directed tests steer the block through the core model. An operand can be
given a long delay and released by the test in a chosen cycle, the store data
of an op can wait for the writeback of a chosen load, and dispatch and commit
can be stopped per thread. The model can also log every writeback and
completion of a thread with its cycle, ROB ID, data and cause.

TLB model
~~~~~~~~~

Each thread has a page map (VA page to PA page, or a page-fault or
access-fault page) and a small FIFO TLB. Every request is answered in the next
cycle. A miss joins the walk of its page, takes a free walk tag of its thread,
or shares a busy tag when all four are taken. A walk ends after a random
latency, from zero (wake-up in the cycle of the miss answer) up, installs the
page and raises its bit on ``tlb_wake_i`` for one cycle. Faults are only
reported once the page has been walked.

Cache and memory models
~~~~~~~~~~~~~~~~~~~~~~~

Line data lives in one memory model, with the fill latency of its L2. Each LSU
has its own L1 model with line state (absent, readable, writable) and its own
copy of each present line, so a second LSU can share the memory later. An
ownership fill takes the line from every other L1 through an L2 invalidation.

* Two read ports answer hit, miss or busy in the next cycle. Busy is random.
  Miss and busy answers carry random data, and so does every answer without a
  read.
* The write port answers in the next cycle. A write merges only into a
  writable line. A read in the cycle of a write returns the old data.
* Miss requests are taken under random ``miss_ready_i``. Fill done comes after
  the L2 latency, one per cycle, and the line is visible from the next cycle.
  A request for a line already present leaves it unchanged.
* Random evictions and L2 invalidations of present lines are presented on the
  invalidation port and held until taken. A fill for a line with a notice
  pending waits for the notice.
* A test can place its own notices, each from a due cycle and ahead of the
  random ones. A notice can carry an 8-byte store of another hart (hart 6 in
  the reference model), which is written to memory in the cycle after the
  notice is taken, as by a core that has just gained ownership. The model
  records it as a store of that hart and one write at the coherence point, so
  the sequential check and the RVWMO checker see a legal write. When the line
  is absent at the due cycle the store lands at once, without a notice.
* Pages can be mapped by both threads, so that one thread's line writes meet
  the other thread's loads.
* The miss handling of the cache model is reset with the block, so requests
  outstanding at a reset are dropped without a fill done. Line state, data and
  pending invalidations stay, and the TLB model is not reset at all, so walks
  started before the reset still end with their wake-ups.

Port checks
~~~~~~~~~~~

=============================  ====================================================================
Port                           Checked
=============================  ====================================================================
all outputs                    valid, credit, ready and busy outputs low in reset. Every credit
                               high in the first cycle after reset. Credits and status do not
                               change within a cycle
dispatch                       tag queue matches the op. The entry is not held by a live op, not
                               in its operand drain hold and not released by commit in the same
                               cycle. The generation toggles on every allocation
credits                        a thread below its reserve (its half in strict mode) for four
                               cycles without an allocation has "can take one"
load writeback                 names a live load of the thread with its ROB ID and LQ index,
                               once per allocation, no earlier than four cycles after the base,
                               data zero on an exception
completion                     names a live SQ op of the thread, once, data zero. A store no
                               earlier than five cycles after its base and after its data. A
                               fence only once the ROB head named it, and a FENCE with W before
                               and R after only once every older store of the thread is written
TLB                            the VA lies in the thread's page map. Load pipes ask with load
                               access, the store-address pipe with store access
cache read                     PA in the thread's pages. The two reads of a cycle on different
                               banks. Need-writable clear (no atomics)
cache write                    line in the thread's pages. Non-empty mask. The write carries the
                               next run of committed stores of its thread to one line, merged in
                               order, each committed before the write cycle (this also holds for
                               refused writes)
miss request                   shared mode: held with its content until ready. Strict mode: never
                               two cycles in a row for one thread, and a request not taken comes
                               back unchanged two cycles later, in its owner's next slot. A new
                               request only on an MSHR
                               with none outstanding. No second outstanding request for a line.
                               Line in the thread's pages
invalidation                   ready low only in reset, within four cycles after an ownership
                               fill (the fill cycle counted), or with an atomic busy. A notice for the line of an
                               ownership fill is not taken before the write retry
registers                      read data valid exactly in the cycle after a read
replay, atomic busy            replay requests are acted on. ``atomic_busy_o`` stays low while
                               no atomic is dispatched
=============================  ====================================================================

Snoop monitor
~~~~~~~~~~~~~

The snoop tests run a monitor over every notice taken in cycle c and every
line write answered done in cycle c. A notice concerns the loads of both
threads, a write those of the other thread. For the loads of its line:

* none is written back without an exception in c or c+1, because a load in
  P2 or P3 in c must be cancelled
* the loads written back before c and still neither committed nor killed in
  c+1 are replayed. A replay request in c+1 must name the oldest of them or
  an older op. The ROB head presented in c is exempt, and so is the oldest op
  left after the commits of c, because the specification does not say on
  which side of those commits the oldest uncommitted memory op is taken
* a request with reason snoop in c+1 must name one of those loads that has
  not committed in c+1 and is not the ROB head of c

The exempt load may return the value from before the write, so its value is
not compared with the sequential model, and neither is a load of a word that
both threads store to. The RVWMO checker still judges both. At the end, the
snoop replay counter (0x50) of each thread must equal the requests with reason
snoop that the monitor saw, except in ``snoop_random``, where a flush can drop
a pending request and the counter is only printed.

Snoop replay is not built yet, so every snoop test fails at its first load
that needs a replay or a cancelled writeback, and each run is listed in the
known-issues file. On the present build the runs of the list report:

======================  ==========================================================================
Run                     First failure
======================  ==========================================================================
snoop_corr.1            younger load written back in cycle 10, not named after the L2
                        invalidation of cycle 11
snoop_evict.1           load written back in cycle 11, not named after the eviction of cycle 14
snoop_csb_write.1       load written back in cycle 10, not named after thread 1's write answered
                        done in cycle 21
snoop_stages.1          load in P2 at the L2 invalidation of cycle 109 written back in cycle 110
                        with the value read before it
snoop_storm.1           load written back in cycle 10 with the value read before the L2
                        invalidation of that cycle
snoop_ownership_hold.1  load written back in cycle 13, not named after the notice taken in cycle
                        29, after the ownership fill of cycle 27 and the retry in 28
dr2_snoop_commit.1      load still uncommitted in cycle 114 not named after the L2 invalidation of
                        cycle 113
snoop_random.1, .2      load written back in cycle 3691 (765), not named after the notice of cycle
                        3793 (866)
======================  ==========================================================================

With the replay checks of the monitor turned off in a local build, which is
not part of the tree, ``snoop_corr`` and ``snoop_csb_write`` go on to read new
then old and fail in the RVWMO checker, and ``snoop_random`` commits a load
whose value predates another hart's write and fails the sequential check.

At the end of every test the block must go quiet, with every status count
zero, every committed store written to the cache, the memory equal to the
model's memory, and the counters for loads written back without an exception
and for dropped operands equal to the testbench's counts. The store counter
must lie between the fault-free store completions and all completions. A
watchdog fails a test when no op commits or takes its exception for 5,000
cycles while work remains, and at a cycle limit (400,000 unless
``+max_cycles`` says otherwise).

Reference model
---------------

``blsu_ref.c`` keeps a page map per hart and a byte memory per address space
and executes each hart's ops in program order: loads with sign or zero
extension, stores, fences, and already AMOs, LR and SC for the build that has
them. It reports the exception of an op with the RISC-V priority (misaligned,
then page fault, then access fault) and its value, and in this build it raises
address-misaligned for an access that crosses an 8-byte word. The full rule,
two halves translated apart, is a mode of the model.

The testbench calls the model at commit and when it takes an exception, so the
model sees exactly the architectural op stream. The threads of a test use
disjoint physical pages, so the sequential value is the only legal one and
every load is checked exactly. The model also records every op with the value
the design returned, and every effective cache write in the global order of
the write port, each stamped with its cycle. The RVWMO checker below reads
these records.

After a reset of the block the model memory is reloaded from the memory model,
because committed stores still in the CSB are lost by specification.

RVWMO checker
-------------

``blsu_rvwmo.c`` decides whether the recorded execution is legal under RVWMO,
that is whether some global memory order explains every load value. It needs
no sequential value, so it keeps working once harts share memory.
``finish_checks`` calls it at the end of every run, after the memory
comparison, and a violation fails the run with ``the recorded execution breaks
RVWMO``.

We build the execution from the records as follows:

* Coherence order. The write records that cover a byte give its coherence
  order, after the initial value. Each record byte is matched to a store of the
  writing hart in program order, taking the latest store that fits, so equal
  data never leaves a later store unwritten. Stores passed over were merged
  into the record and are placed just before the store it carries. A record
  byte that matches no store is a violation.
* Reads-from. A load byte may read the initial value, a byte a record left in
  memory, or the youngest older store of its own hart to that byte even when
  that store is not written yet (forwarding). Coherence bounds the choice to
  writes no older than the hart's last store and last read of the byte, and
  older than its next store. A load byte with no candidate is a violation.
* Equal values. Among several candidates we take the oldest. The bytes of an
  aligned load prefer the store that is the only possible source of another of
  its bytes. When a cycle runs through a load that has other candidates, the
  next candidate is tried, up to 64 times, before the cycle is reported.
* Preserved program order, rules 1 to 8 of the RVWMO chapter of the
  unprivileged specification: a store after an access to the same byte,
  same-byte loads that read different writes with no store between them, a
  load of an AMO or SC value, FENCE with every pred and succ combination of R
  and W, FENCE.TSO (R before R and W, W before W), acquire, release, RCsc pairs
  and LR and SC pairs. Fences and annotations connect through ordering nodes,
  so the graph grows linearly with the ops.
* Global memory order. A depth-first search looks for a cycle in ppo, rfe, co
  and fr.
* Atomicity. For an AMO, and for a successful SC with its paired LR, no write
  of another hart may fall between the source of the read and the write, byte
  by byte. An SC that succeeds without a paired LR is a violation.
* An aligned access is one memory operation. A misaligned one is split into
  byte accesses, as RVWMO allows.
* The bits above a load's bytes must be its sign or zero extension.

A block reset loses the committed stores still in the CSB, and the testbench
then reloads the model memory. Every ``blsu_ref_mem_set`` after a record opens
a new epoch. Epochs are checked one by one, each from the memory at the end of
the previous one with the reloaded words on top. A store lost with a reset is
placed after every written store of its byte, and only its own hart can read
it.

The checker does not cover:

* the syntactic dependency rules 9 to 13, because the records carry no
  register dependencies (the testbench supplies every operand itself, so these
  runs have none)
* the I and O bits of FENCE, because every access is to main memory
* the reservation set beyond the bytes an LR read and its SC wrote, and
  whether a failed SC should have succeeded
* the final memory, which the memory comparison checks

Each violation is printed as a line starting with ``RVWMO violation:``,
followed by the ops involved, each with hart, program order number, class,
size, VA, PA, value read, store data and commit cycle. A cycle is printed op by
op with the kind of each edge and its byte or fence. At most 8 violations are
printed per epoch. Every run prints ``RVWMO: N ops and M writes in E epochs, V
violations``.

=========================================  ===============================================
Entry point                                Use
=========================================  ===============================================
``blsu_ref_set_cycle(cycle)``              stamps the records that follow
``blsu_ref_execute(...)``                  records an op at commit, each hart in program
                                           order. ``func`` carries the AMO function in
                                           bits 4 to 0, release in bit 5, acquire in bit 6
``blsu_ref_cache_write(hart, line, ...)``  records an effective write in the global order
                                           of the coherence point
``blsu_rvwmo_check()``                     checks every epoch, prints, returns the number
                                           of violations
``blsu_rvwmo_check_execution(x, file)``    checks one execution given as arrays
=========================================  ===============================================

The self-test ``blsu_rvwmo_test.c`` checks hand-written executions against
their expected verdicts. ``make test`` builds it into ``build/model`` and runs
it as ``unit_rvwmo``, which fails if any verdict differs.

=====================================================================  =========
Execution                                                              Verdict
=====================================================================  =========
MP with no fence, FENCE W,W only, R,R only, or a reader FENCE W,R      legal
MP with FENCE W,W and R,R, with RW,RW, or with FENCE.TSO on both       illegal
CoRR new then old (one write, two writes, two readers in two orders)   illegal
CoRR old then new                                                      legal
same-byte loads around a FENCE R,R, new then old                       illegal
a load value no write holds, a record byte no store holds              illegal
aligned load of a store whose low byte equals the old value            legal
aligned load torn between two writes                                   illegal
misaligned load torn between two writes                                legal
SB, SB with FENCE.TSO                                                  legal
SB with FENCE RW,RW                                                    illegal
LB, 2+2W and IRIW without fences                                       legal
LB with FENCE R,W or FENCE.TSO, 2+2W with W,W, IRIW with R,R           illegal
load forwarding its own store before the write                         legal
SB with forwarding, with and without FENCE R,R                         legal
two stores merged into one write                                       legal
load reading a write older than its own older store                    illegal
LR and SC with the other store after the SC, or read by the LR         legal
failed SC after another store                                          legal
LR and SC with another store between the LR's source and the SC        illegal
SC without an LR                                                       illegal
AMO then another store, load of its own AMO's value                    legal
another store between an AMO's read and write                          illegal
MP through an AMO with release and an AMO with acquire                 illegal
MP through AMOs without annotations                                    legal
=====================================================================  =========

Tests
-----

A run is ``tb_sim +test=NAME +seed=N`` with optional plusargs and ends with
``TEST PASSED NAME`` or ``TEST FAILED NAME: reason``.

=====================  ======================================================================
Test                   What it checks
=====================  ======================================================================
random                 Random programs on both threads (``+threads=1`` for one), 2,500 ops
                       each: loads of every size and sign, stores, fences, faulting pages,
                       accesses misaligned within a word and crossing one, a hot set of lines
                       for forwarding and partial overlaps, late operands, both flush kinds,
                       TLB misses, cache misses, busy answers, evictions and invalidations,
                       backpressure on the miss port. Profiles: ``flush`` (many flushes and
                       late operands), ``miss`` (cold cache, slow fills, frequent evictions),
                       ``tlb`` (two-entry TLB, long walks), ``stress`` (slow commit, full
                       queues), ``strict`` (strict mode set before traffic)
reset                  Three resets of the block alone in mid-traffic. In the first cycle
                       after each: a dispatch, a register read (MODE reads zero), an
                       invalidation (must be taken) and, when one was in flight, a stale late
                       operand (must be dropped)
fwd_partial            A store covering bytes 3 to 6 (and other partial covers) of a younger
                       8-byte load: the load is written back only after the store's line write
                       and returns memory with the store's bytes. The partial-overlap counter
fwd_full               Loads of every size and offset inside an older store, with commit held,
                       so each value must come from the SQ. The forwarding counter
fwd_wait_data          The same with the store data 20 cycles late: no load is written back
                       before the data. The store-data wait counter
miss                   Cold lines on both threads under miss-port backpressure: values, read
                       requests only, and a line requested again only by a load that read it
                       in the cycle of its fill
miss_same_line         Two loads on different banks of one absent line, picked together: both
                       read the cache in one cycle and one miss request leaves
csb_order              Runs of stores over four lines per thread, one line needing ownership:
                       the line write order of each thread follows its store order
write_miss             Stores to readable and absent lines: a refused write, an ownership
                       request, the retry after the fill. An L2 invalidation arrives with every
                       ownership fill and must wait for the retry. Lines only stores use get
                       ownership requests only
pool_borrow            Thread 0 alone reaches reserve plus pool (48 LQ, 36 SQ). Thread 1 then
                       gets its reserve and, once thread 0 drains, borrows from the pool
reserve                Thread 1 holds reserve and pool, thread 0 one below its reserve can
                       dispatch one more, and at its reserve with the pool full has no credit
flush_sweep            A flush from a load hit, a load miss, a store and a forwarded load, 1 to
                       12 cycles after its dispatch. The killed op is never written back or
                       written to the cache, and the op runs again correctly
operand_flush          Loads killed while waiting for their base, the stale base sent within
                       the drain limit and dropped, the entry allocated again after the hold
operand_pair           Stores whose base and data arrive late in the same cycle on the two
                       ports, each read back by a load
exceptions             Load and store page faults and access faults and word-crossing loads
                       and stores between other ops, on both threads. Cause and value from the
                       model, exactly one exception per faulting op
fence                  Stores, some to lines needing ownership, then FENCE RW,RW, FENCE.TSO or
                       FENCE W,R and loads, on both threads
csr                    Reset values, unmapped addresses, clamping, read-only bits, a read in the
                       cycle after a write, a mode change there and back, a counter cleared by
                       a write while the other thread's stays
dr3_cap_oldest         Thread 0 with ten loads waiting for forwarded store data and thread 1
                       with twelve loads waiting on misses, both at their replay cap, when
                       the base of thread 0's oldest load arrives last. That load must be
                       written back within 8 cycles of its base and before any of the store
                       data. In every second round the store data is presented only after
                       that load's writeback, so a cap that held the oldest load would hang
                       the thread
dr5_miss_merge         A committed store to an absent line, refused by the cache, and two
                       loads on other banks of the line that read it in one cycle, with
                       ``miss_ready_i`` low for 45 cycles. The loads follow the store by 1 to 13
                       cycles, so the misses meet in either order. One miss request and one
                       fill per line, both loads written back after the fill, the store
                       written once
dr6_pool_return        Thread 0 alone takes reserve and pool of the LQ, then of the SQ.
                       Thread 1 then reaches its reserve within half its reserve plus 4
                       cycles, has credit whenever it is 3 or more below it, and takes
                       nothing from the pool. While thread 0 commits two ops every four
                       cycles and keeps dispatching, thread 1 must borrow beyond its reserve
                       beside thread 0 doing the same. Then thread 0 one below its reserve
                       beside a full pool has "can take one" and not "can take two", and
                       exactly one more op is accepted
dr8_interrupt_sweep    An interrupt on each thread at every cycle 1 to 48 after the start of
                       a call and return sequence (pushes and pops on the stack, data loads
                       and stores, late operands on most ops). Each cycle runs twice, once
                       dispatching again at once and once holding dispatch until the thread's
                       LQ and SQ are empty, which gives the flush-to-quiet time. Stale
                       operands are sent within the drain limit and must be dropped
r4_generation_reuse    Thread 0 is steered onto LQ 48 to 63 (thread 0 takes the lowest free
                       entries, thread 1 the highest). Its load in LQ 63 waits for a base 30
                       cycles late, is flushed 5 cycles after dispatch, and its stale base
                       comes 30 cycles after the flush while thread 1 allocates as fast as
                       entries free. LQ 63 must not be allocated within 32 cycles of the
                       flush, the stale base must be dropped and counted, and after the hold
                       thread 1 takes LQ 63 twice in a row, the second time with the stale
                       generation, and loads its own values
r5_ownership_hold      Store streams over three absent lines per thread, one thread at a
                       time, with a fixed fill latency of 10 cycles. With every ownership
                       fill the L2 presents an invalidation of the line, held until taken.
                       The write retry must come within 4 cycles of the fill and be done, and
                       the invalidation must be taken no earlier than the retry and no later
                       than 5 cycles after the fill
r6_quota_full          MSHR_QUOTA written with 16 for thread 0 reads back 15. With thread 0's
                       replay cap at 64 and 400-cycle fills, 40 misses of thread 0 hold 15
                       MSHRs and never more. Thread 1's first miss must then leave before any
                       fill
mode_switch            MODE set to strict during traffic of both threads: the pending bit,
                       every credit low until both threads are quiet, and the mode read back
                       within 4 cycles of that. In strict mode every cache read, taken miss
                       request and line write of a cycle belongs to one thread, and the owner
                       alternates cycle by cycle. Back to shared during traffic. Then
                       REPLAY_CAP and MSHR_QUOTA writes during miss traffic (thread 0 cap 2,
                       quota 2): read back, thread 0 holding at most 2 MSHRs at each new
                       request from 40 cycles after the write and at most 3 waiting loads
latency                Load-to-use measurements, below
throughput             Load and store rate measurements, below
fairness               Fairness measurements, below
strict_trace           Strict-mode isolation measurement, below
snoop_corr             Two loads of one word on thread 0, the older waiting for a late base and
                       the younger written back first. Another hart then writes the word and
                       its L2 invalidation is taken in cycle c. The younger load must be named
                       by a snoop replay request in c+1, and both loads return the new value,
                       so the pair never reads new then old
snoop_evict            Eviction notices for lines with four written-back loads held before
                       commit, on both threads, with the ROB head on the line or on another
                       line. One request in c+1 names the oldest load that is not the head
snoop_csb_write        A page mapped by both threads. Thread 1 stores to a line whose loads
                       thread 0 holds written back, and the request follows one cycle after
                       the done answer. In every second round thread 0 loads the stored word
                       twice, the younger first, and must not read new then old
snoop_stages           A load whose base arrives in cycle t and another hart's write to its
                       word taken in t to t+7, an older load at the ROB head. Classed by its
                       cache read, the load is in P0 or P1 (no request, it misses and reads
                       the new value), in P2 or P3 (not written back in c or c+1, read again)
                       or written back (named in c+1), and each class must occur. Then loads
                       committing in c or c+1 keep the old value and are not named, and a load
                       at the head keeps its value while the younger load is named
snoop_storm            40 loads of thread 0 on one line. A notice follows every writeback on
                       the line, every second one with another hart's write, and the ROB
                       commits the head three cycles after its writeback. Each commit must
                       follow the previous one within 150 cycles, which only the exemption of
                       the oldest op allows
snoop_ownership_hold   A store to a readable line commits and three loads behind it are held
                       written back. The notice of another hart's write is presented 0 to 3
                       cycles after the ownership fill. It is not taken in the fill cycle or
                       before the retry, is taken within 5 cycles of the fill, and the second
                       load is named in the cycle after. Both threads
dr2_snoop_commit       Six loads held before commit, four on the line of another hart's write
                       taken in cycle c. Commit starts 3 cycles before c to 3 after, with one
                       or two commits a cycle, on both threads. Loads committed in c or c+1
                       keep the old value and are never named, and the others are replayed
snoop_random           The random programs with evictions and L2 invalidations at 20 and 10
                       per mille a cycle, and another hart writing words that the threads load
                       and never store, at 20 per mille a cycle (``+remote_rate``)
iss_replay             A program trace (``+trace=PATH``) replayed through thread 0, or with
                       ``+dual`` the same program on both threads on their own physical pages,
                       with the random delays and flushes of the random test. Each load value
                       is checked against the trace and against the model
=====================  ======================================================================

The traces come from the single-thread programs, as described under program
replay traces. The make target writes one line per trace and variant into
``build/tb/iss_tests.txt``.

Measurements
------------

A measurement prints ``MEASURE name value target t MET`` or ``MISSED``, or
``target none INFO`` when it has no target. A missed target is reported and
does not fail the test, and every value of the run is still checked. Missed
targets are listed with their best value in the known-issues file as comments.

==========================  ===================================================  ========
Name                        How                                                  Target
==========================  ===================================================  ========
load_to_use_hit             Cycles from the base on the dispatch port to the     at most 4
                            value on the writeback port, warm line and TLB,
                            median of nine
load_to_use_hit_late_base   The same with the base on a late-operand port        at most 4
load_to_use_forward         A load of a resolved, uncommitted store's bytes      at most 4
loads_per_cycle             Writebacks per cycle over 20,000 cycles of a 2:1     at least 1.8
                            load and store stream from both threads, every
                            access a hit, after 2,000 cycles of warm-up
stores_per_cycle            Store completions per cycle over the same window     at least 0.9
fairness_sequential_misses  Thread 1's writebacks and store completions per      at least 0.9
                            cycle on the 2:1 all-hit stream of the throughput
                            target, beside thread 0 streaming sequential 8-byte
                            loads over absent lines, divided by its rate alone.
                            Shared mode, fill latency 1 (the shortest the model
                            gives), 3,000 cycles after 500 of warm-up
fairness_strided_misses     The same with thread 0 loading a new line with       at least 0.9
                            every load
fairness_loads_only_*       The same two with thread 1 running loads only,       none
                            which alone fill both load pipes. Reported for
                            information
flush_to_quiet_max          Most cycles from an interrupt until the thread's     none
                            status shows no LQ and no SQ entry, with dispatch
                            held, over the interrupt sweep on both threads.
                            Entries in the operand drain hold and committed
                            stores still in the SQ count, the CSB does not
strict_trace_differences    Entries of thread 1's writeback and completion       0
                            trace (cycle from its start, ROB ID, data, cause)
                            that differ between a run alone and a run beside
                            thread 0's loads, stores, cache misses and TLB
                            misses, strict mode
==========================  ===================================================  ========

The strict-mode comparison holds only while the models do not couple the
threads, so ``strict_trace`` runs with these settings:

* a fixed walk latency of 6 cycles and a TLB of 3 entries per thread, so both
  threads take TLB misses
* a fixed fill latency of 10 cycles. Strict mode sends each thread's miss
  requests in its own slots, so with an even latency every fill done falls in
  its owner's slot parity and the single fill port never delays one thread's
  fill for the other's. The test fails if any fill done came later than due
* no busy answers, evictions or L2 invalidations, and ``miss_ready_i`` always
  high
* each thread on its own pages, every operand with dispatch (the late-operand
  ports are shared), and a core model without random stalls or flushes

The second run of thread 1 uses fresh pages holding copies of the first run's
data and line states, the same ROB IDs and an empty TLB, and starts in a cycle
of the same slot parity.

Settings
--------

The binary is built by ``make tb-build`` with Verilator ``--binary --timing
--assert`` and ``--x-assign unique --x-initial unique``. Every run in the list
adds ``+verilator+rand+reset+2 +verilator+seed+N``, so state the design does
not reset starts random, and every RTL assertion is live. ``make tb-test`` runs
the list with ``run_tests.py``. A run passes only with its ``TEST PASSED``
line and exit status zero. A crash, a time-out (300 s), an assertion error or
a missing line is a failure. Runs named in ``dv/tests/known_issues.txt`` fail
as ``KNOWN`` without failing the suite, and a listed run that passes is
reported so that its line can go.

Planned cases
-------------

These need parts that are not built yet, or are not written yet:

* Violation search, once loads run ahead of unresolved older stores: a
  younger overlapping load in P2, P3 or written back when the store reaches
  S3, the replay request naming the oldest such load in the cycle after S3,
  the store completing no earlier than that cycle, a load in P0 or P1 seeing
  the store instead, a load that forwarded from a younger store not named,
  and a replay request for an op killed or committed in that cycle ignored.
* Store-set predictor: training by a violation, a load waiting on its
  predicted store, clear by register and by interval, and per-thread sets in
  strict mode. The loop ``L: p = p->next; S: store to [p]`` with L and S in
  one set checks that the last fetched store is read at dispatch in program
  order, including an older store of the same dispatch group, so that L waits
  on the store before it and never on the younger store that needs its value.
  The thread must not hang.
* Atomics: AMO and SC never forward, a load behind an AMO or SC waits for its
  completion, an SC after its reservation is invalidated, misaligned LR, SC
  and AMO. The read-write window starts in the cycle of the atomic's cache
  read, so a write of the other thread to the line presented in that cycle
  must be held until the atomic's write, and so must an invalidation.
  ``atomic_busy_o`` stays high until the block receives the atomic's commit,
  with an interrupt offered in every cycle from the completion to the commit:
  the ROB must commit the atomic first and the atomic must never run twice.
* Split accesses crossing an 8-byte word, each half translated on its own,
  with a fault on either half and on both (the reference model has the mode).
* Two LSU instances on the shared memory model, where the L2 takes a line from
  one L1 when the other gets ownership, with the litmus tests that need it.
  The RVWMO checker already takes harts 0 to 3.
* Fairness at the write port: a thread with a ready write granted within two
  cycles while the other thread writes continuously.
