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
less than 128 apart. The ROB head is the oldest uncommitted op. A test can
place an ALU op ahead of every op in the ROB, which is then the head up to a
chosen cycle and commits in it, and no memory op commits before it. The ROB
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

The ROB never flushes an atomic at its head once it may have started. An
interrupt that falls while the head is an atomic not yet completed waits for
the completion. The completed atomic then commits in the cycle of the
interrupt, which flushes the ops behind it. A mispredict flush never starts
at such an atomic. The model fails the test when a flush kills an atomic
after a cache read of its word. For litmus counters, the store data of an SC
can be the value of an earlier op plus a constant, presented once that op has
completed.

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
  read. The model keeps the interface's busy rules. It never answers a
  shared-mode read of a fill cycle busy, and after two busy answers in a row
  to one thread's reads of a word it answers that thread's next read of the
  word hit or miss. A separate check of every answer fails the run when a busy
  answer breaks either rule.
* The write port answers in the next cycle. A write merges only into a
  writable line. A read in the cycle of a write returns the old data.
* Miss requests are taken under random ``miss_ready_i``. Fill done comes after
  the L2 latency, one per cycle, and the line is visible from the next cycle.
  A request for a line already present leaves it unchanged.
* Random evictions and L2 invalidations of present lines are presented on the
  invalidation port and held until taken. A fill for a line with a notice
  pending waits for the notice. In strict mode a notice is presented only in
  slots of the thread whose ways hold its line, and one not taken by the end of
  the slot is withdrawn until that thread's next slot.
* With ``+knob_bank_conflict=1`` a read and a write or fill of one cycle meet
  on the banks. A line write takes the banks of its byte mask and a fill takes
  every bank, and a read of the same cycle on a taken bank answers busy, except
  a shared-mode read in a fill cycle. The default leaves reads and writes
  independent.
* The model takes the slot owner from ``slot_o`` at the start of every cycle.
  While ``slot_o.strict`` is set, a thread's fill done is presented, and its
  line written, only in a cycle that thread owns. Each line records the half
  of the ways that holds it and the thread whose miss brought it in. A line
  placed by a test sits in the half of the thread whose page holds it, a
  strict-mode fill in its thread's half (moving the line if the other half held
  it), and a shared-mode fill in a half chosen by address bits. In strict mode
  a read or write finds only lines of its thread's half, and in the first
  strict cycle every line whose half differs from the thread that brought it
  in is dropped. A random eviction in strict mode names only a line of the
  cycle's owner.
* A test can set ``fill_notice`` of the cache model (per mille of shared-mode
  fill cycles) to present a notice of the filled line in the cycle of its fill
  done, with another hart's store when ``fill_notice_write`` is set. The
  notice goes out only when no other notice is held, and while the knob is set
  the model fails the run if such a notice is taken in the fill cycle.
* A test can place its own notices, each from a due cycle and ahead of the
  random ones. A notice can carry an 8-byte store of another hart (hart 6 in
  the reference model), which is written to memory in the cycle after the
  notice is taken, as by a core that has just gained ownership. The model
  records it as a store of that hart and one write at the coherence point, so
  the sequential check and the RVWMO checker see a legal write. When the line
  is absent at the due cycle the store lands at once, without a notice.
* A test can hold the fills of a line until a given cycle, for every thread or
  for one, and can have the next read of a thread's word answered busy, which
  stands for a conflict the model does not track, like the random busy
  answers.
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
                               data zero on an exception. A committed load whose youngest
                               older overlapping op is an AMO or SC was written back after that
                               op's completion
completion                     names a live SQ op of the thread, once, data zero except for an
                               atomic. A store no earlier than five cycles after its base and
                               after its data. A fence only once the ROB head named it, and a
                               FENCE with W before and R after only once every older store of
                               the thread is written. An atomic likewise after its base and
                               data and only once it was the ROB head, an SC with 0 or 1, and a
                               faulting atomic without a cache read of its word
TLB                            the VA lies in the thread's page map. Load pipes ask with load
                               access, the store-address pipe with store access, or with load
                               access for an LR
cache read                     PA in the thread's pages. The two reads of a cycle on different
                               banks. Need-writable only on the word of a live AMO or SC of the
                               thread, which must be at the ROB head
cache write                    line in the thread's pages. Non-empty mask. The write carries the
                               next run of committed stores of its thread to one line, merged in
                               order, each committed before the write cycle (this also holds for
                               refused writes). A write with exactly the bytes of a live AMO or
                               SC carries its result, computed from the line as it stood. Each
                               AMO and successful SC is written once by its commit cycle, and a
                               failed SC or an LR not at all. From the atomic's last read to its
                               write no invalidation is taken and no write of the other thread
                               to the line is done
miss request                   shared mode: held with its content until ready. Strict mode: never
                               two cycles in a row for one thread, and a request not taken comes
                               back unchanged two cycles later, in its owner's next slot. While an
                               atomic of the other thread that has read its line is uncommitted,
                               which covers the line claim, it may come back in a later slot. A
                               new request only on an MSHR
                               with none outstanding. No second outstanding request for a line.
                               Line in the thread's pages
invalidation                   ready low only in reset, within four cycles after an ownership
                               fill (the fill cycle counted), or with an atomic busy. A notice for the line of an
                               ownership fill is not taken before the write retry
slot                           ``slot_o`` does not change within a cycle. In strict mode the owner
                               alternates every cycle and is thread 0 in the first strict cycle.
                               Every TLB request, cache read, cache write and miss request of a
                               strict cycle carries the owner's thread. Mismatches are counted
                               per port and reported at the end of the tests that check them
registers                      read data valid exactly in the cycle after a read
replay, atomic busy            replay requests are acted on. ``atomic_busy_o`` of a thread is
                               high in every cycle from an atomic's first cache read to its
                               commit, and only then (the commit cycle may go either way)
=============================  ====================================================================

Snoop monitor
~~~~~~~~~~~~~

The snoop tests run a monitor over every notice taken in cycle c and every
line write answered done in cycle c. A notice concerns the loads of both
threads, a write those of the other thread. For the loads of its line:

* none is written back without an exception in c or c+1, because a load in
  P2 or P3 in c must be cancelled, except the ROB head of c, which keeps its
  value
* the loads written back before c and still neither committed nor killed in
  c+1 are replayed. A replay request in c+1 must name the oldest of them or
  an older op. Only the ROB head presented in c (``rob_head_i`` before the
  commits of c) is exempt, so a load that becomes the head through a commit
  in c must still be named unless it commits in c+1
* a request with reason snoop in c+1 must name one of those loads that has
  not committed in c+1 and is not the ROB head of c

The exempt load may return the value from before the write, so its value is
not compared with the sequential model, and neither is a load of a word that
both threads store to. The RVWMO checker still judges both. At the end, the
snoop replay counter (0x50) of each thread must equal the requests with reason
snoop that the monitor saw, except in ``snoop_random``, where a flush can drop
a pending request and the counter is only printed.

With snoop replay built, every snoop run of the list passes. The monitor used
to exempt the oldest op left after the commits of c as well, and
``snoop_random`` with seed 2 failed on it, because the block named such a load
in c+1 as the specification asks. With only the ROB head of c exempt, both
``snoop_random`` runs of the list pass, and so do seeds 3 to 6 run by hand.
``snoop_storm`` commits its 40 loads under 40 notices in 739 cycles, each
commit within 150 cycles of the previous one.

``snoop_head_cycle`` has the load behind the ALU head at P0 or P1 in 6 rounds,
at P2 or P3 in 4 and written back in 6. In two rounds the load reads the
noticed line in the cycle in which the ALU op commits, and it is cancelled
there. ``snoop_commit_before`` names the younger load in all 8 rounds.

``snoop_stages`` used to stop in round 5, the first round whose load is
written back before the notice. The block named the load in the cycle after
the notice, as specified, and the core model replayed it. The replayed load was
dispatched again from the program with the same held base (1,000 cycles late),
which the test had released only for the first dispatch, so the round could
not end within its 300 cycles. This was a fault of the test, not a livelock.
The test now gives the load its base with dispatch once the first base is
released. The 300-cycle limit of a round is the test's own guard against a
hang, not a figure of the specification.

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
then page fault, then access fault) and its value. A plain access that crosses
an 8-byte word is split: the first half is translated, then the second half from
the first byte of the next word, and the first fault found is reported with the
address of its half. The halves may fall on two physical pages. The older rule,
address-misaligned for every crossing access, is still a mode of the model
(``blsu_ref_reset(0)``).

A committed split store enters the drain order as two stores, one per half, so
a line write may carry either half alone or both together.

The testbench calls the model at commit and when it takes an exception, so the
model sees exactly the architectural op stream. The threads of a test use
disjoint physical pages, so the sequential value is the only legal one and
every load is checked exactly. The model also records every op with the value
the design returned, and every effective cache write in the global order of
the write port, each stamped with its cycle. The RVWMO checker below reads
these records.

After a reset of the block the model memory is reloaded from the memory model,
because committed stores still in the CSB are lost by specification.

The model cannot see notices, the other thread's writes or flushes, so the
outcome of an SC comes from the testbench, which follows each thread's
reservation by cycle as the Atomics section of the interface specification
states it:

* a read that hits on the word of an LR at the ROB head sets the reservation
  on its line in the read cycle
* a notice accepted on the line, the other thread's write to the line in the
  cycle of its done answer, a mode switch and the thread's SC clear it, a
  clear wins over a set of the same cycle, and no flush clears it
* at commit an SC must return 0 when the reservation set by the latest LR that
  read before the SC's last cache read, and completed without an exception,
  still holds in the cycle after that read, and 1 otherwise

The testbench passes the outcome to the model, which records it with the SC,
and the RVWMO checker reports an SC whose result differs from it. Two cases
are left open, and there the testbench accepts either result and notes the SC:

* a younger load of the LR's word hits while the LR is the ROB head, no
  need-writable read of the LR hits, and a clear of the line falls between
  two such reads, because the testbench cannot tell which plain read was the
  LR's
* the other thread's write to the line is answered done in the cycle of the
  LR's read, because the specification does not say whether the LR sets its
  reservation in its read cycle or with its hit answer

RVWMO checker
-------------

``blsu_rvwmo.c`` decides whether the recorded execution is legal under RVWMO,
that is whether some global memory order explains every load value. It needs
no sequential value, so it keeps working once harts share memory.
``finish_checks`` calls it at the end of every run of both testbenches (after
the memory comparison in the single-LSU testbench), and a violation fails the
run with ``the recorded execution breaks RVWMO``.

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
  whether a failed SC should have succeeded, unless the testbench gave the
  SC's outcome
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
``blsu_ref_sc_rule(hart, rule)``           outcome of the hart's next SC: succeeds, fails,
                                           or open (either result)
``blsu_ref_cache_write(hart, line, ...)``  records an effective write in the global order
                                           of the coherence point
``blsu_rvwmo_check()``                     checks every epoch, prints, returns the number
                                           of violations
``blsu_rvwmo_check_execution(x, file)``    checks one execution given as arrays
``blsu_rvwmo_write_log(path)``             writes every record as a line of text
``blsu_rvwmo_check_log(path, file)``       checks such a log as ``blsu_rvwmo_check`` does
=========================================  ===============================================

The two-LSU testbench writes the log with ``+rvwmo_log=PATH`` before its
check, and ``rvwmo_test --log PATH`` checks a log again, so a failing
execution can be reduced or edited by hand outside the simulator.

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
SC result other than the outcome the testbench gave                    illegal
SC result as given, or either where the outcome is left open           legal
AMO then another store, load of its own AMO's value                    legal
another store between an AMO's read and write                          illegal
MP through an AMO with release and an AMO with acquire                 illegal
MP through AMOs without annotations                                    legal
WRC over harts 0, 2 and 1 (two LSUs), without fences                   legal
WRC over two LSUs with FENCE RW,RW and R,R                             illegal
IRIW with each reader beside a writer, without and with FENCE R,R      legal, illegal
two iterations in one epoch, two stores merged into one write          legal
the same with the second iteration reading new then old                illegal
records written to a log and read back, CoRR old then new              legal
the same, new then old (the log must give the verdict of the records)  illegal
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
csr_clear_event        Thread 0's load counter cleared in a cycle that brings it writebacks,
                       during a stream of 400 hits. The counter must then hold exactly the
                       loads written back from the write cycle on
miss_all_alloc         Both threads at a quota of one MSHR, each held by a load miss, with the
                       CSB's ownership request and an AMO's refused. A quota write lets both
                       through, and two loads to absent lines on two banks reach P3 0 to 7
                       cycles later, so in one round all four requesters allocate in one
                       cycle with four MSHRs. One request per line, of the right kind
atomic_kill_armed      An AMO at the head flushed in the cycle after its first armed cycle,
                       while ``atomic_busy_o`` is low, in shared and strict mode on both
                       threads. No read of its line up to the flush, one write after its
                       second run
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
                       within 4 cycles of that. ``slot_o.strict`` changes once, between the
                       quiet cycle and the readback, with thread 0 owning the first strict
                       cycle. In strict mode every request at the ports carries the slot
                       owner's thread, and every cache read, taken miss request and line
                       write of a cycle belongs to one thread. Back to shared during
                       traffic. Then REPLAY_CAP and MSHR_QUOTA writes during miss traffic
                       (thread 0 cap 2, quota 2): read back, thread 0 holding at most 2
                       MSHRs at each new request from 40 cycles after the write and at most
                       3 waiting loads. Last, strict and back to shared once more, each
                       switch with traffic in flight. Every op of both threads commits once
                       with its checked value
strict_load_to_use     Strict-mode load-to-use measurements, below
strict_random          Random programs of 2,000 ops on both threads in strict mode, with
                       flushes, faults, cache and TLB misses and ``+knob_bank_conflict=1``.
                       The slot checks at the ports must find no mismatch, and at least one
                       read must have met a write or fill on its bank
strict_mshr_wake       Strict mode, a fixed fill latency of 40 cycles. Thread 1 takes its 8
                       MSHRs with misses, a ninth miss waits for an MSHR, and 20 hits on the
                       ninth load's bank follow. It runs alone, then beside thread 0 missing
                       on a new line with every load, so that thread 0's fills fall while the
                       ninth miss waits. Thread 1's trace must be the same in both runs
strict_miss_request    The same program of thread 1, beside thread 0's misses with every miss
                       request in thread 0's slots refused by the L2 while thread 1 runs.
                       Thread 1's trace must be the same in both runs
strict_invalidation    Strict mode, a fixed fill latency of 10 cycles. Thread 1 runs 240
                       loads and stores on its lines, with an L2 invalidation of one of them
                       every 7 cycles of its run. It runs alone, then beside thread 0 storing
                       to absent lines, with an eviction of every line thread 0 gets for
                       ownership, placed at once so that it meets the CSB's hold. Thread 1's
                       writebacks, completions, commits and taken notices must fall in the
                       same cycles in both runs, and at least one of thread 1's notices
                       must be taken within 4 cycles of a thread 0 ownership fill
strict_switch_lines    Thread 1 maps a page of thread 0 as well. In shared mode thread 1
                       loads the first half of its own page, and in the second run thread
                       0 then loads every line of the shared page. After the switch to strict
                       mode thread 1 loads every line of both pages. Its miss requests and
                       trace must be the same in both runs, some lines that thread 0 warmed
                       must still be in thread 0's ways after the switch, and thread 1 must
                       hit on some of its own lines
latency                Load-to-use measurements, below
throughput             Load and store rate measurements, below
fairness               Fairness measurements, below
fair_atomics           Fair-share measurement beside atomics, below
fair_split             Fair-share measurement beside crossing loads, below
fair_rare_misses       Fair-share measurement beside a thread that misses rarely, below
fair_lq_share          LQ share of the thread on misses, below
fair_seq_partner       Fair-share measurement beside a sequential partner that misses one
                       line in 16, below
fair_lq_gaps           Fair-share measurement of a partner with idle gaps beside slow
                       misses, below
fair_atomics_bank      Fair-share measurement of a partner on the bank of the other
                       thread's atomics, below
fair_fill_busy         Fair-share measurement of a one-bank partner with a cache that makes
                       reads busy for writes and strict-mode fills of their bank, below
fair_store_memset      Fair-share measurement of an all-hit partner beside a memset of the
                       other thread, with a cache that makes reads busy for writes, below
fair_store_hits        The same beside stores that hit at stride 64, below
fair_atomics_both      AMOs of both threads, the other thread's on the bank of the first
                       thread's ready loads, below
fair_lr_spin           Fair-share measurement of a partner on the bank of an LR spin loop,
                       below
strict_trace           Strict-mode isolation measurement, below
strict_trace_atomics   Strict-mode isolation with atomics and notices on both threads, below
strict_atomic_slots    Quiet core and memory, fills of 20 cycles. In strict mode both threads
                       run AMOs, LR and SC pairs, SCs without a reservation and LRs alone, on
                       writable and on absent lines. Every atomic must complete on
                       ``complete_o`` in a slot of its own thread, the owner taken from the
                       slot rule and checked against ``slot_o``, and an AMO or a successful
                       SC exactly two cycles after its write is granted. In eight rounds an
                       LR or a failing SC of one thread, its first read a hit or a miss,
                       meets the other thread's load miss on its line, whose request the
                       cache refuses until the atomic's first read. That request must not be
                       presented before the cycle after the atomic's completion. In shared
                       mode an AMO or a successful SC must complete two cycles after its
                       grant. Fails when a kind of op, first answer or round did not occur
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
snoop_head_cycle       An ALU op is the ROB head up to cycle c and commits in c. The load right
                       behind it gets its base in t and another hart's write is taken in
                       c = t to t+7, as in ``snoop_stages``. The load must be cancelled or
                       named in c+1 like any younger load, though it is the head from c+1,
                       and return the new value
snoop_commit_before    A load commits in c-1, a load of another line waiting for its base is
                       the head, and a younger load of the first load's line is written back.
                       Another hart's write is taken in c, and the request in c+1 must name
                       the younger load. Eight rounds
snoop_head_fill        A head load misses, and after every fill of its line a notice for the
                       line is presented 1 to 7 cycles later, in shared and then strict mode,
                       on both threads. The load must miss once and write back 4 (shared) or
                       5 (strict) cycles after the fill, and the notice is taken only after
                       the retry's read
snoop_head_join        The head load joins an MSHR that a younger load of its thread took for
                       its line, with its base swept so that its miss answer falls up to the
                       fill cycle, on both threads. A notice of the line is due in the cycle
                       after the fill. The head must not request the line again, must write
                       back within 4 cycles of the fill, and its miss answer must fall in the
                       cycle before the fill and in the fill cycle in some rounds
snoop_head_shared      Shared mode. A head load misses beside the other thread's stream of
                       misses (both threads on misses) and then of hits (the head's thread
                       yielding), on both threads. After every fill of its line a notice for
                       the line is presented 1 to 34 cycles later, over the whole hold. The
                       load must miss once, write back at most 6 cycles after the fill, and
                       the notice is taken only after the retry's read. The run fails unless
                       some fill comes with both threads on misses and some with the head's
                       thread yielding
violation_with_snoop   A store resolves late under a younger load of its word, and a notice
                       with another hart's write lands on the line of another load of the
                       thread 1 to 8 cycles after the store's base, with that load younger and
                       then older than the violating one, on both threads. A notice before the
                       violation request names the other load. When both requests fall in one
                       cycle, only the one naming the older load is sent and its flush kills
                       both loads. Each placement must occur for both orders
iss_replay             A program trace (``+trace=PATH``) replayed through thread 0, or with
                       ``+dual`` the same program on both threads on their own physical pages,
                       with the random delays and flushes of the random test. Each load, AMO,
                       LR and SC value is checked against the trace and against the model,
                       and the written doublewords against the trace's final records
iss_sweep              An interrupt of one thread (``+swept=N``) in every cycle of a window
                       around a call and its return in a compiled program (``+program=``),
                       one run per cycle, beside the other thread running its own program
                       (``+other=``). Described under interrupt sweep, below
atomic_amo             Every AMO function on word and double, with each aq and rl pair, on
                       both threads. Operands and old values around the sign and width
                       limits, so the word results show their sign extension. Each AMO is
                       followed by loads of its word. Values and final memory against the
                       model, and every AMO committed exactly once
atomic_lost_update     Thread 0 runs 80 ``amoswap.d`` on a word while thread 1 stores 120 new
                       values to it, every byte value written once, so the RVWMO checker can
                       place every write and finds a store between an AMO's read and write.
                       The word must end as the last write, and at least one AMO must have
                       met a committed store of thread 1 that was held over its window
r3_atomic_read_cycle   An AMO of thread 0 and a store of thread 1 to the same word, dispatched
                       10 cycles apart either way, so that thread 1's line write falls in
                       every cycle around the AMO's cache read. The AMO's old value and the
                       final word must follow the order of the two writes, and a store held
                       across the window must occur
r5_atomic_ownership    40 AMOs on one absent line with fills of 10 cycles, each ownership
                       fill followed by an L2 invalidation of the line. Every AMO must make
                       exactly one ownership request and read again within 4 cycles of its
                       fill
atomic_lrsc            LR and SC on word and double: success (also with aq and rl, and with an
                       interrupt flush between them), and failure after an L2 invalidation,
                       an eviction, thread 1's write to the word, without an LR, for a second
                       SC and for an SC to another line. A failed SC writes nothing
r2_atomic_interrupt    An AMO, an SC and an LR, each with an interrupt in every cycle from 0
                       to 10 after its completion while its commit is held, and at 1 to 10
                       cycles after its dispatch. The atomic must commit in the interrupt
                       cycle, run once and never be dispatched again
dr1_atomic_forward     Stores, AMOs, failed and successful SCs to one word with the atomic's
                       base late, each followed by loads of the same bytes that could pass
                       it. The loads wait for the atomic's completion and read memory
atomic_exceptions      Misaligned AMO and SC (cause 6) and LR (cause 4), and atomics on the
                       page-fault and access-fault pages, between aligned atomics. Every
                       fault is taken with the model's cause and value, none reads the cache
=====================  ======================================================================

The random test takes ``+mix_atomic=N`` for N per mille of atomics among its
ops, drawn over every AMO function, LR and SC with random aq and rl, one in
twenty misaligned. ``strict_trace`` with ``+atomic_kind`` adds a sixth run in
which thread 0's traffic comes in groups of ten ops on one of its eight hot
lines. Each group holds an aligned doubleword atomic (seven in ten an AMO of
any function, one an LR, two an SC, aq and rl random), then nine plain loads
and stores to the other words of that line. The plain ops never touch the
atomic's own word, because loads behind an AMO of their word meet the LQ
assertion listed as a known issue.

Atomics
~~~~~~~

The atomic checks of the port table hold in every test, so the random line
with atomics runs them all under flushes, misses and invalidations. The
directed tests each reach one case of the review with a condition that shows
the case was met: a store of thread 1 held over an AMO's window, one ownership
fill per AMO, an interrupt taken with the atomic's commit.

We ran every atomic line of ``dv/tests/tests.txt`` and
``dv/tests/mp_tests.txt`` once on the build with the atomics unit:

* ``r3_atomic_read_cycle``, ``r5_atomic_ownership``, ``atomic_lost_update``,
  ``atomic_lrsc``, ``r2_atomic_interrupt`` and ``atomic_exceptions`` pass.
* The litmus runs ``mp_amo`` and ``sb_amo`` pass with no forbidden outcome in
  200 iterations, and ``lrsc_counter`` passes with the counter equal to the
  successful SCs in all 200 (158 distinct outcomes).
* ``atomic_amo``, ``dr1_atomic_forward``, the random lines 14 and 15 and both
  ``corr_amo`` runs stop at the LQ's assertion ``a_result_reason``, a few
  cycles after an AMO that has loads of its word behind it. This is under
  diagnosis and listed as a known issue.
* ``strict_trace`` 2 passes. Thread 0's atomic traffic commits 397 ops while
  thread 1 runs its program, and thread 1's trace beside it matches the run
  alone in all 400 entries. Thread 1 runs no atomics and the run sees a
  single invalidation, so the coupling through serialized atomics and the
  held invalidation port is not reached by this run.

``random`` 2, ``write_miss``, ``snoop_corr`` and ``mp_fence`` were run again
on the changed core and cache models.

The traces come from the single-thread programs, as described under program
replay traces. The make target writes one line per trace and variant into
``build/tb/iss_tests.txt``. The interrupt sweep reads ``NAME.trace`` from the
folder in ``BLSU_ISS_DIR`` (``build/iss`` when unset), which ``make tb-test``
sets to the trace folder of its build.

Atomic programs and reservation corners
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two compiled programs bring atomics into program replay. ``amo.c`` runs every
AMO function in word and doubleword size with each of the four aq and rl
pairs, on both halves of a doubleword and on operands around the sign and
width limits, and then counter, bitmap and spin-lock idioms, some with rd =
x0. ``lrsc.c`` runs LR/SC add loops of both sizes, compare-and-swap loops that
leave an LR without its SC when the value differs, a lock-free stack, and an
SC right after a successful SC, which must fail. Both check their own results,
so a zero exit status under QEMU already confirms each program.

In replay every AMO, LR and SC result is compared with the trace at commit,
beside the model's check, and every doubleword the program wrote is compared
with the trace's final record at the end. Random notices are held off while a
thread has an LR or SC in its ROB or a committed LR without its SC, because a
notice on the reserved line lets the SC fail where the trace shows a success.
The directed tests below run with quiet core and memory settings and a fill
latency of 20 cycles, and each notes how often it reached its case.

==============================  ==================================================================
Test                            What it checks
==============================  ==================================================================
atomic_replay                   Thread 0 replays one program (``+program=``, default ``lrsc``) and
                                thread 1 another (``+other=``, default ``amo``), each on its own
                                pages, traces from ``BLSU_ISS_DIR``. Run 2 swaps the programs and
                                turns off random flushes
b5_flush_keeps_reservation      A committed LR, a store whose base comes 24 cycles late, a younger
                                load of the store's bytes and the SC, with the predictor off. The
                                store's S3 replays the load, a flush that neither kills the LR nor
                                names the head (the store is not yet committed). In odd rounds a
                                directed flush names the SC instead. The SC must succeed. A round
                                counts only when the flush came after the LR's commit and before
                                the store's, and at least 8 of 16 must count
b5_flush_clears_reservation     An LR behind a head load whose base is late, killed by a directed
                                flush before it can read. The path after the flush holds the SC in
                                its place (the SC must fail) or the LR again (the SC must succeed).
                                Then a committed LR, a head load and an interrupt naming that load
                                (the SC must succeed, since no flush clears a reservation). A
                                failed SC makes no effective write
b2_lr_window                    An L2 invalidation of the reserved line presented 1 to 3 cycles
                                after the LR's read, then an SC, which must fail. Then thread 1's
                                store to another word of the line, dispatched at offsets from -8 to
                                16 cycles around the LR. The SC must fail when thread 1's line
                                write was taken in or after the LR's read cycle and succeed when
                                it was taken before. Fails if no store was pending at the read
b1_atomic_readable              AMOs, and SCs after an LR, on a line present but not writable, on
                                both threads. One ownership request for the line, no read request,
                                and completion within the fill latency plus 40 cycles of reaching
                                the ROB head
a14_commit_notice               Loads A, M and B, A and B on one line. A alone commits in c-1 and
                                a notice of the line with another hart's write is taken in c, with
                                M the ROB head. The snoop monitor requires the request of c+1 to
                                name B, and B must return the new value. Fails if no notice was
                                taken exactly in c
==============================  ==================================================================

We ran these tests, the replays of both programs on one and two threads, and
``random`` 14 and 15, ``iss_sweep`` 1 and 2 and every other ``iss_replay`` run
once, on the present RTL:

* ``b5_flush_clears_reservation``, ``b1_atomic_readable``,
  ``a14_commit_notice`` and ``b2_lr_window`` pass. In ``a14_commit_notice``
  all 12 notices were taken in the cycle after the older load's commit.
* In ``b2_lr_window`` every notice was taken 3 cycles after the LR's read
  whether it was presented 1, 2 or 3 cycles after it, and the 4 writes of
  thread 1 that were pending at the read were taken 3 cycles after it, so the
  present RTL holds both through R+2. The cases of a notice taken in R+1 and
  a write taken in R are therefore not reached.
* ``b5_flush_keeps_reservation`` fails in its first round, and both
  ``atomic_replay`` runs and the ``lrsc`` replays fail at an SC that QEMU
  completed with success. In each the thread had taken a flush after the LR's
  read that neither killed the LR nor named the ROB head (a violation replay
  or a mispredict flush of a younger op), which is finding B-5. These runs
  are listed in the known issues until its fix. In a scratch build whose SC
  check only printed the result, all 16 rounds of
  ``b5_flush_keeps_reservation`` reached the case and every SC returned 1.
* The ``amo`` replays pass on one and two threads, and ``random`` 14 and 15,
  both sweeps (flush-to-quiet 34 cycles as before) and the replays of the
  other programs pass with the changed trace path. Their traces are unchanged
  apart from the added final records, and the programs' code is the same
  under RV64IMAC.

With the SC outcome judged by the reservation rule (see the reference model),
we ran every atomic line of ``dv/tests/tests.txt`` above, ``random`` 11 to 15
and 18, ``strict_trace`` 1 and 2, ``fair_atomics`` 1 and 2, both
``atomic_replay`` runs and the ``lrsc`` and ``amo`` replays on one and two
threads, on the RTL with the rule that no flush clears a reservation. All
pass. The two SCs of ``b2_lr_window`` whose LR read in the cycle of thread 1's
done answer are the only ones whose outcome was left open, and both succeeded.
The two-LSU litmus runs with atomics (``mp_litmus`` 134 to 138, ``lrsc_counter``
among them) pass with the same judge, on a build before the per-thread
sequencers. On the build with the per-thread sequencers, 53 runs of the list
(``random`` 1 to 18, ``reset``, the forwarding, miss, fence and exception
tests, ``mode_switch``, ``snoop_corr``, ``snoop_random``, ``split_values``,
every strict-mode test other than ``strict_trace`` and every atomics test
other than ``atomic_replay``) pass with the judge, and so do ``strict_trace``
1 to 3, ``atomic_lrsc`` and ``b2_lr_window``.
Under the earlier rule, in which a flush that left no older op uncommitted
cleared the reservation, the SCs that failed ``atomic_replay`` 1 and the
two-thread ``lrsc`` replay followed an interrupt flush in the cycle of the LR's
commit, so the rule required them to fail.

To see the LR/SC replay pass end to end, we also ran ``atomic_replay`` with
``lrsc`` on thread 0 and ``amo`` on thread 1, random flushes off and every
operand with dispatch (``+knob_flush_mispredict=0 +knob_flush_interrupt=0
+knob_base_late=0 +knob_data_late=0``), seeds 1 to 6. Five pass with 1,002
atomics committed and 154 final doublewords matching the traces. Seed 3 fails
at an SC after a violation replay of a younger load while the LR was the ROB
head, which is again finding B-5. These runs are not in the lists.

SC outcomes and per-thread strict atomics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The SC failures of ``atomic_replay`` 1 and ``iss_replay`` 2 (``lrsc``) came
from a flush of the op right behind a committed LR, in the LR's commit cycle.
The next cycle's ROB head was empty, which the unit read as a trap and so
cleared the reservation, while the instruction-set simulator had no flush at
all. Since the specification now keeps the reservation over every flush, both
runs pass. The failures of the atomics unit testbench at seeds 3, 4, 10, 11
and 14 were in its model: the testbench changed the mode between two clock
edges and cleared its reservation a cycle after the RTL, which clears it in
the first cycle of the new mode as specified. The mode now changes at the
start of a cycle, and the reserved line sits on the notice port in the switch
cycle and the next, so the exact hold check sees the clear.

We ran, on the RTL with one sequencer per thread in strict mode:

=============================================  ==================================
Run                                            Result
=============================================  ==================================
``make lint elab``                             clean
atomics unit testbench, seeds 1 to 16          1,077,618 to 1,098,300 checks
                                               each, all passed
atomics unit testbench against copies of the   each fails through the
RTL with the strict start held while the       testbench's own checks (held
other sequencer is busy, and with the retry    pick and window checks)
of a read in the other thread's window
removed
top-level atomics, strict and snoop runs       51 passed, 0 failed
(``atomic_*``, ``b1`` ``b2`` ``b5`` ``a14``,
``r2`` ``r3`` ``r5`` and ``dr1`` atomics
runs,
``strict_*``, ``snoop_*``,
``dr2_snoop_commit``,
``dr9_strict_alias``, ``mode_switch``,
``fair_atomics`` 1 and 2, ``random`` 14 and
15,
units ``atomic`` 1, 3, 4, 6, 9, 10, 11, 14)
``atomic_replay``, every ``iss_replay``,       33 passed, 0 failed (on the RTL
``b5_*``, ``atomic_lrsc`` and the other        before the per-thread sequencers)
atomics runs
all 18 ``random`` runs, ``latency``,           35 passed, 0 failed
``throughput``, ``csb_order``, ``fence``,
``exceptions``, ``reset``, ``miss``,
``write_miss``, ``flush_sweep``,
``dr8_interrupt_sweep``,
``r1_pointer_chase``,
``random_speculation``
``strict_trace`` with                          0 differences in the runs started
``+atomic_kind +mix_atomic=250``, seed 112,    at the solo run's frame slot
not listed
                                               (misses, passing, atomics), 368
                                               and 367 in the runs started 6
                                               and 4 slots off (mixed, flushes)
=============================================  ==================================

``strict_trace`` aligned each run's start only to the slot pair, so a thread 1
program with atomics was compared at another frame slot in some runs, and its
atomics then read up to seven cycles apart from the solo run. It now starts
every run at the solo run's place in the eight-slot frame, and the run above
is ``strict_trace`` 3 of the list, which finds no difference in thread 1's 402
entries beside any of the five kinds. The two-LSU litmus runs with atomics (``mp_litmus``
134 to 138) pass on this RTL, ``lrsc_counter`` with 87 outcomes in 200
iterations.

Strict-mode atomics on a shared line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``review_amo_streams`` runs 24 AMOs on each thread to their own words of one
line in strict mode, with ownership fills two cycles after the request, and
fails when an AMO has not completed 74 cycles after its turn.
``review_lock_release`` has thread 1 spin with loads on a lock word in its own
ways while thread 0 releases the lock with an ``amoswap``, and checks the
swap's bound and that the loads see the old value and then only the new one.
Both failed on the RTL before the line claim. The first RTL with the claim
still failed ``review_amo_streams``, where thread 1, holding the claim, had its
retried read refused by the window of thread 0's read made again in the slot
before, and that read now opens no window.

We ran, on the RTL with the line claim and the shared ownership-sequence
module (``make tb-build`` without coverage):

=============================================  ==================================
Run                                            Result
=============================================  ==================================
``make lint elab``                             clean
``review_amo_streams`` 1,                      both passed, 48 ownership fills
``review_lock_release`` 1                      and no write answered not writable
                                               in the AMO streams
atomics runs (every run whose name holds       45 passed, 0 failed, with the
``atomic``), ``strict_trace`` 1 to 3,          program traces of ``make
                                               iss-traces``
``strict_trace_atomics`` 1 to 3,
``csb_order``, every ``snoop_*`` run,
``miss``, ``write_miss``, ``mode_switch``,
``random`` 11 to 15 and 18
``strict_trace`` and ``strict_trace_atomics``  0 differences in all six runs
atomics unit testbench, seeds 1, 3, 4, 6, 9,   1,409,000 to 1,436,000 checks
10, 11 and 14                                  each, all passed
``make formal``                                passed, with ``p_claim_kept_back``
                                               in the miss table's bounded proof
formal broken line ``csb_hold_every_line``     caught at step 5 and by the random
on the CSB with ``blsu_ownership``             run
=============================================  ==================================

The rest of the top-level runs and the other mutants were not made on this
RTL.

Slow ownership beside the line claim
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``claim_lock_release`` and ``claim_amo_streams`` repeat ``review_lock_release``
and ``review_amo_streams`` with every miss request of thread 0 refused from its
first presentation for about 18 cycles (9 of its slots) and then filled two
cycles after it is taken, as an L2 with 20-cycle ownership answers would. Thread
1's requests are taken at once. An AMO must complete within the bound of the
review runs plus 40 cycles for two such waits, and each run fails when no
request of thread 0 was refused.

We ran, on the RTL in which the claim's count stops for the op's ownership
wait, its fill hold and its busy retries (``make tb-build`` without coverage):

=============================================  ==================================
Run                                            Result
=============================================  ==================================
``make lint elab``                             clean
``claim_lock_release`` 1                       passed, swap read in cycle 48,
                                               written 84, done 87, 9 of thread
                                               0's presentations refused
``claim_amo_streams`` 1                        passed, 48 ownership fills, 216
                                               presentations refused
every run whose name holds ``atomic``,         56 passed, 0 failed, and
``strict_trace``, ``csb``, ``snoop``,          ``review_head_crossing`` 1 failed
``miss``, ``review_`` or ``claim_``, and       as listed among the known issues
``mode_switch``, with the program traces
of ``make iss-traces``
atomics unit testbench, seeds 1, 3, 4, 6, 9,   1,414,000 to 1,434,000 checks
10, 11 and 14                                  each, all passed
atomics unit testbench on a copy of the RTL    seeds 1 and 3 fail with 55 and 42
whose count does not stop in the fill hold     claim mismatches
``make formal``                                passed, and the miss table's
                                               random run with paused claims
                                               (499 requests, 51 cycles held by
                                               a claim)
``claim_lock_release`` 1 on the RTL before     failed, the swap not completed
this change (its testbench build, with the     115 cycles after its turn, three
new runs)                                      writes answered not writable
``claim_amo_streams`` 1 on the RTL before      passed, so this run does not
this change                                    reach the starved AMO of H-2
mutant rows of the changed RTL files (10, 12,  4 killed, row 35 waived as
24, 35 and 36), one schemata build             equivalent
=============================================  ==================================

Atomic completion slots
~~~~~~~~~~~~~~~~~~~~~~~

``strict_atomic_slots`` judges every atomic completion from the ports. Slot n
counts from the first cycle with ``slot_o.strict`` high, and the owner that the
slot rule gives must agree with ``slot_o``. A write is granted in the cycle it
is presented on the cache write port. In the claim rounds the other thread's
request is refused until the atomic's first read, so it is pending when the
claim starts, and a round fails when it was not. None of these atomics counts
near the claim's bound of 32 cycles.

We ran it once on the present RTL (``strict_atomic_slots`` 1). It fails at the
first completion, thread 0's ``amoadd.d`` read in cycle 24 (slot 0), granted in
cycle 28 (slot 4) and completed in cycle 31 (slot 7), where the Atomics rules
give cycle 30 (slot 6). It is listed among the known issues. On a build that
printed the three checks instead of failing, which is not kept, all 64
strict-mode completions fell in a slot of the other thread, the 24 strict-mode
AMOs and successful SCs completed three cycles after their grant, and in all
eight claim rounds the other thread's request was presented in the cycle of
the LR's or failed SC's completion. The shared-mode AMOs and SCs completed two
cycles after their grant, and the rest of the run passed.

Loads passing stores
~~~~~~~~~~~~~~~~~~~~

The tests below need loads that execute ahead of older stores of their thread
whose address is unknown. Each of them runs a port monitor beside the usual
checks:

* A store-address TLB request that hits marks its store's S3 two cycles later.
  The store is found by its word among the thread's unresolved stores whose
  base came at least two cycles before the request. When two such stores share
  the word, the store is not checked.
* A fault-free store completes no earlier than the cycle after its S3.
* A violation request in cycle X names a load of the thread that is live, or
  that a flush killed in X or X-1. A store of the thread had its S3 in X-1,
  is older than the load, overlaps it in bytes and has not completed before X.

The core model acts on a request only for an op dispatched before the request
cycle, because an op dispatched after a flush can take the ROB ID of the killed
op. The directed tests clear the predictor through PREDICTOR before the first
dispatch, because reset leaves the predictor arrays as they are, and all but
the predictor tests also disable it, so that every passing load is a
violation. Their stores and loads sit on warm lines and TLB pages.

======================  =====================================================================
Test                    What it checks
======================  =====================================================================
violation_corner        A store covering bytes 3 to 6 of a younger 8-byte load. When the
                        store's base comes 12 cycles late, the load executes first and one
                        violation request names it in the cycle after the store's S3, the
                        ROB flushes it in the next cycle, and the load fetched again waits for
                        the store's line write. When the load's base comes after the S3, it
                        waits for the line write with no request. The violation counter
                        equals the number of requests
violation_overlap       Every store size and offset inside a word (21 positions) against
                        loads of every size and offset in that word, the store's base 10
                        cycles late. A request exactly when bytes overlap. ``+stride=N``
                        takes every Nth load position
violation_oldest        A store with five younger loads, some overlapping, the younger loads
                        given their base first, and an overlapping load older than the store.
                        The request names the oldest younger overlapping load, and every load
                        after it is fetched again
violation_back_to_back  Two stores resolving in consecutive cycles. With a load for each, the
                        younger store's load being the older one, both requests come and are
                        acted on. With one load overlapping both, the second request, for a
                        load that the first replay kills in that cycle, may be dropped
violation_flush         A passing load flushed by the core one cycle before the store's S3,
                        in the S3 cycle or in the request cycle. No request in the first case,
                        at most one in the others, never acted on, and the load fetched again
                        is never named
violation_source        A passing load that forwarded from a store younger than the resolving
                        one (no request), from an older store in the SQ, from the CSB while
                        the older store waits 120 cycles for ownership, and from the cache
                        (one request each)
r1_pointer_chase        The loop ``L: p = p->next; S: store to [p]`` for 64 iterations with
                        fixed PCs. The base of S and of the next L is presented in the cycle
                        after L's writeback. Every iteration commits within 200 cycles of the
                        one before. The thread drains after iterations 16 and 48, where the
                        violation counter is read. With ``+predictor=1`` the requests and the
                        counter fall from the first 16 iterations to the last 16 and the
                        store-set wait counter is nonzero. With ``+predictor=0`` they do not
                        fall and the wait counter stays zero
predictor_counters      Twenty passes of a store and an overlapping load with fixed PCs,
                        first with the predictor off (a request for every load, wait counter
                        zero), then on after a clear (fewer requests, wait counter nonzero,
                        and from the second pass after the first violation each load written
                        back after its store's S3). The violation counter equals the requests
                        in both phases
dr2_store_commit        Both threads run 300 groups of a store, 70 % with a late base, and one
                        to three loads of the same word, with commit as early as the interface
                        allows. Every store completion is checked against its S3, and at least
                        20 violations must occur
dr9_strict_alias        The ``strict_trace`` comparison with the predictor on and cleared
                        before each run, thread 0 running 1,500 pairs of a store and an
                        overlapping load on the PCs of thread 1's loads and stores. Thread 1's
                        trace must not change, and thread 0 must have violations and store-set
                        waits
random_speculation      The random test on both threads with a hot set of lines, 70 % of the
                        store bases 1 to 20 cycles late, and load and store PCs from pools of
                        32 each, as in a loop. ``+predictor=0`` or ``1``. Each violation
                        counter is at least the thread's requests, the wait counter is zero
                        with the predictor off, and some violation must occur
storeset_flush          A violation trains a store PC and a load PC into one set. Then 16
                        rounds of a store of the set whose base comes 12 cycles late and a
                        load of its word with the trained PC, killed by a directed flush 1
                        to 4 cycles after dispatch that names the store (even rounds) or the
                        load (odd rounds), so the flush meets the load's prediction in t+1
                        and t+2. After the core dispatches them again, every load must be
                        written back after its store's S3 with the store's data, with no
                        violation, one store-set wait per round at least, and every flush
                        taken
======================  =====================================================================

In the present build loads wait for every older store address, so each of
these tests fails at its first check that a load passed a store (or, for
``r1_pointer_chase`` and the counter tests, at the missing violations). They
are listed in ``dv/tests/known_issues.txt`` until the feature is built. The
existing tests were run with the changed core model and pass.

Split accesses and faults
~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run a port monitor beside the usual checks. It notes the PA of
every TLB answer with a page or access fault, which has no meaning, and fails
the run on any cache read of that word or miss request for that line. It also
logs every replay request. The tests map their own pages from VA
``0x6000_0000`` (thread 1 from ``0x6100_0000``), so the pages of a test lie in
VA order and a crossing access can end on a chosen page. Physical pages are
drawn at random, so the two halves of a page-crossing access never sit on
adjacent physical pages.

=====================  ======================================================================
Test                   What it checks
=====================  ======================================================================
split_values           Every size and offset that crosses an 8-byte word (halfword at 7,
                       word at 5 to 7, doubleword at 1 to 7), each crossing a word inside a
                       line, a line inside a page and a page, on both threads with the
                       random delays, misses, evictions and rare flushes. Each case loads
                       the bytes, stores them, loads them whole and by their two words and
                       loads them again behind FENCE W,R. Values against the model, final
                       memory, and no exception
split_faults           Crossing loads and stores of every size whose second half has a page
                       or an access fault (the exception value must be the first byte of
                       the next word), whose halves both fault (the first half's fault, the
                       access's own address), and whose first half alone faults. Between
                       them, crossing ops whose second half misses the TLB (the first page
                       translated ahead, the second not) or the cache (second line absent,
                       which must then be requested), and clean ops after every faulting
                       one. Cause and value of each exception, the exception count, and no
                       cache read, line write or miss request on the lines only faulting
                       ops use, including the good half of a faulting op
split_fault_order      Split loads across a page on both threads, each half on a page that is
                       normal, has a page fault or an access fault, and is held by the TLB or
                       missing from it. Every one of the 36 pairings runs once per thread on
                       its own pair of pages, one pairing at a time, so that no older
                       exception flushes the load and runs it again after the walk. The load
                       must take the first half's fault with the load's address, else wait
                       for the first half's walk, else take the second half's fault with the
                       first byte of the next word. Cause and value of every load (none for a
                       clean one), the exception count, a walk of every missing page the load
                       had to wait for, and the port monitor
split_fault_effects    A doubleword store faulting on its second half (every fourth round an
                       aligned store on a page-fault page), its exception held back by an
                       older load whose base is late. A younger load of its first word
                       passes it, and a load of that word and a byte load of its first
                       byte follow after it completes. All three must return memory (or
                       their own page fault), so nothing forwards. The same PCs every round
                       with the predictor on: no violation request, and the violation,
                       predicted-store wait and forwarding counters stay zero. Then random
                       programs on both threads after the eight flushes
split_forward          With commit held, a split store forwards to the largest aligned load
                       inside each half, to a load of its own bytes and to a halfword split
                       load inside it. The forwarding counter must count every one. Then
                       aligned stores under one half or both halves of split loads (values
                       only, the load may forward or wait). Last, partial overlaps (an
                       aligned halfword under a split load's second half, a split store
                       under an aligned load, a split store under a split load): the load
                       is written back only after the store's line write, and the
                       partial-overlap counter counts each
split_store_one_write  Split stores whose halves share a line, on both threads at once so
                       that the threads share the write port, 48 rounds. A round holds the
                       split store alone (its CSB empty), behind an older store of another
                       line, behind an older store of another word of its own line, or
                       between two older stores of other lines and a younger byte store of
                       its own line. Each split store has a line of its own, and its bytes
                       must reach the cache in exactly one line write, done at once, whose
                       mask holds both halves. Values against the model and final memory
split_latency          Lone loads with warm lines and TLB: aligned, split across a word, a
                       line and a page. Then, with a fill latency of 10, an aligned miss and
                       split loads with only the first or only the second half's line
                       absent. Nine of each, see the measurements
split_replay           A split load executed ahead of an older doubleword store to the
                       first word of its second half's line must be named by one violation
                       request and flushed. A split load written back and held from commit
                       by an older load must be named by a snoop request in the cycle after
                       an L2 invalidation, with another hart's write, of its second half's
                       line. Six rounds of each, and the violation and snoop counters
split_violation_page   A doubleword store across a page, its base late, and a younger load
                       that executes first, 12 rounds: a byte inside the second half on the
                       next page, the last byte of the first half, or a doubleword on the
                       next page past the store. The two virtual pages lie on unrelated
                       physical pages. The speculation monitor checks each violation request
                       against the physical bytes of both halves. One request in the cycle
                       after the store's S3 for the first two kinds, none for the third, and
                       the violation counter
split_data_wake        With commit held, a split load whose second half is covered by an
                       older doubleword store with late data, the data delay swept over 2 to
                       8 cycles, 14 rounds. In the rounds where the data is written in the
                       second half's P3 the load must be written back 4 cycles later, and at
                       least one round must reach that case
fault_aligned          Aligned page and access faults of every size, loads and stores, on
                       both threads, each followed by a store and loads misaligned inside one
                       word, which execute normally. Cause and value of each exception, the
                       exception count, and the port monitor
=====================  ======================================================================

The random mix turns its crossing accesses into split ones with
``+split_crossing``: 40 % of them then cross a line and some of those cross
into the next page when it is mapped. The list runs it on the default and the
``tlb`` profiles. The compiled program ``misaligned`` (packed records of 15
bytes, a copy between odd offsets eight bytes at a time, and every doubleword
offset across a page) is replayed through ``iss_replay`` like every other
program. A trace replays under the split rule, because the instruction-set
simulator performs each access whole.

On the build with split accesses we ran every test above once (seeds 101 to
108, ``split_values`` twice), ``random`` 16 and 17 with ``+split_crossing``,
``iss_replay`` of ``misaligned`` on one thread and on both, ``random`` 2 and
``exceptions`` 1:

* ``split_values``, ``split_faults``, ``split_replay``, ``fault_aligned``,
  ``split_latency``, both random runs and both replays pass. No faulting TLB
  answer was used at the cache ports (396 in ``split_faults``, 356 in
  ``fault_aligned``). ``split_latency`` measured a split load at 4 cycles on
  hits across a word, a line and a page (an aligned hit also takes 4), and at
  19 cycles with either half missing at a fill latency of 10, the same as an
  aligned miss.
* ``split_fault_effects`` stopped at its exception count, which did not include
  the loads of its two aligned rounds. Those loads fault on their own page
  again after the store's flush, so 14 is right and the test now expects it.
  Every check before the count passed.
* ``split_forward`` stopped at the partial-overlap counter (2 after 6
  overlaps), because the store could drain before the load searched the SQ.
  The test now holds commit under each overlap and requires the load to wait.
* ``exceptions`` 1 fails, because it still counts its word-crossing loads and
  stores as faulting ops, which the split rule now performs.

The corrected ``split_fault_effects`` and ``split_forward`` have not been run
yet, and neither has the full list.

Three later changes have their own tests: the fault order of a split load
(``split_fault_order``), one line write for a split store inside a line
(``split_store_one_write``) and the speculation monitor's byte compare for a
store across a page (``split_violation_page``). On a build of these tests with
the RTL and the monitor from before the changes, ``split_fault_order`` 1 and 2
fail at a load whose first half faults once walked and which reported its
second half's fault, ``split_store_one_write`` 1 fails at a split store written
in two line writes, and ``split_violation_page`` 1 fails at the monitor's check
of the violation request for a load inside the second half. On the changed
build every run of the test list passes (102 runs, among them the corrected
``split_fault_effects`` and ``split_forward``, with the interrupt sweep reading
the compiled programs' traces), and so do the 14 replays of the compiled
programs on one thread and on both. The SQ unit
testbench, which now checks the first-half flag of every transfer, passes with
seeds 1 and 2 (5,632,951 and 5,657,600 checks). ``make lint`` and ``make elab``
are clean. The CSB's formal harness leaves the new flag free and has not been
run.

Two builds with the kept word of a crossing head load (the second with
``review_head_shared_line`` added, the RTL the same) ran the head-load runs
(``review_head_crossing``, ``review_head_join``, ``review_head_owed`` 1 and 2,
``review_head_shared_line``, ``snoop_head_fill``, ``snoop_head_join``,
``snoop_head_cycle``), every split run with ``split_data_wake``, the random
lines 1 to 18, ``snoop_random``, ``strict_random`` and five other strict-mode
runs, 27 runs on the first build and 35 on the second. All passed.
``review_head_crossing`` wrote back 4 cycles after the fill of the second line
in both rounds, ``split_data_wake`` had the data written in the second half's P3
in 2 of its 14 rounds, and in ``review_head_shared_line`` one of the two head
loads missed again after the other thread's fill in each of the 8 rounds. The
LQ unit testbench passes with seed 1 (3,504,719 checks). On a copy of the RTL
whose split merge drops the second half's wake, ``split_data_wake`` fails at
the first round with the data written in the second half's P3. The full list
and the coverage build were not run on this RTL.

SQ compare from registered addresses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The P2 compare reads the SQ entries' address registers, and the address that
the store-address pipe writes in the same cycle has one compare of its own per
load pipe. The SQ unit testbench counts the forwards whose source's address was
written in the probe cycle (``SeenForwardJustWritten``, at least 10 per run),
and it checks the SQ counts, which are now registered, in every cycle.

==============================================  ==================================
Run                                             Result
==============================================  ==================================
SQ unit testbench, seeds 1 and 2                6,637,065 and 6,640,489 checks
                                                pass, 489 and 461 such forwards
SQ unit testbench, seed 1, on a copy of the     1,485 checks fail at the
RTL whose written entry keeps the registered    forwarding outputs
result of its first half
every run of the test list (``tb_sim``          150 pass, and the 3 known
without coverage)                               failures fail as listed
``latency`` 1 and 2, ``ssit_load_to_use`` 1     every load-to-use 4 cycles
``throughput`` 1                                2.000 loads and 1.000 stores
                                                per cycle
the 18 replays of the compiled programs         pass
``make lint``, ``make elab``                    clean
==============================================  ==================================

The mutant rows of the changed files still find their lines and were not run.

With no word kept from a pass that carries a snoop cancel and the strict-mode
head-load hold limited to the head's own slots, one build ran the
``review_head_*`` runs, every ``split_``, ``snoop_`` and ``strict_`` run and
the random lines 1 to 18, 64 runs in all, and every one passed. The LQ unit
testbench passes with seeds 1, 2 and 3, and its directed head-load hold case
checks a notice with the fill, in shared mode, in each thread's slot in strict
mode and on the kept half's line. On a copy of the RTL without the slot gate
that case fails at the notice in the other thread's slot. The six rows of the
mutant table on the load pipe and the LQ were run from a schemata copy of this
RTL, and all six were killed. No run times a notice
to the read cycle of a load that becomes the head in its P3 cycle, so the
cancel rule of the kept word has no directed run. The full list and the
coverage build were not run on this RTL.

Measurements
------------

A measurement prints ``MEASURE name value target t MET`` or ``MISSED``, or
``target none INFO`` when it has no target. A missed target fails the test once
every measurement of the run has been printed, and the test runner also fails
any run that prints a ``MISSED`` line. A missed figure stands in the
known-issues file as a ``target`` line with its value and reason, and its run
as a known run. Load-to-use is judged by its slowest round.

==========================  ===================================================  ========
Name                        How                                                  Target
==========================  ===================================================  ========
load_to_use_hit             Cycles from the base on the dispatch port to the     at most 4
                            value on the writeback port, warm line and TLB,
                            slowest of nine
load_to_use_hit_late_base   The same with the base on a late-operand port        at most 4
load_to_use_forward         A load of a resolved, uncommitted store's bytes      at most 4
load_to_use_ssit_no_store   ``latency`` run 2 (``+ssit``). A load whose PC hits  at most 4
                            the SSIT, trained by a violation, with no store of
                            its set in the SQ, largest of nine
load_to_use_ssit_store\_    The same with the set's store named, its address     at most 4
resolved                    resolved and the store uncommitted, largest of nine
load_ssit_unresolved\_      The same with the named store's base 10 cycles       none
after_store_s3              late. Cycles from the store's S3 to the load's
                            value, largest of nine. Each load must wait for the
                            S3, forward the store's data and cause no violation
loads_per_cycle             Writebacks per cycle over 20,000 cycles of a 2:1     at least 1.8
                            load and store stream from both threads, every
                            access a hit, after 2,000 cycles of warm-up
stores_per_cycle            Store completions per cycle over the same window     at least 0.9
fairness_sequential_misses  The measured thread's writebacks and store            at least 0.9
                            completions per cycle on the 2:1 all-hit stream of
                            the throughput target, beside the other thread
                            streaming sequential 8-byte loads over absent
                            lines, divided by its rate alone. Shared mode,
                            3,000 cycles after 500 of warm-up
fairness_strided_misses     The same with the thread on misses loading a new     at least 0.9
                            line with every load
fairness_loads_only_*       The same two with the measured thread running        at least 0.9
                            loads only, which alone fill both load pipes, and
                            beside 1-byte (``byte``) and 2-byte (``halfword``)
                            sequential loads over absent lines
fairness_same_bank_*        Loads only on word 0 of 64-byte records, so on       at least 0.9
                            bank 0 and pipe 0 alone, beside the thread on
                            misses loading word 0 of a new line each time
fairness_*_miss_picks       Load-pipe picks of the thread on misses divided by   at least 1
                            the whole periods of 16 cycles in which it has an
                            eligible load, for each of the seven ratios
fairness_*solo_rate         The measured thread's rate alone on each stream      none
fair_atomics                Thread 1's writebacks per cycle on a loads-only      at least 0.9
                            all-hit stream beside thread 0 running AMOs on
                            absent lines, each needing an ownership fill,
                            divided by its rate alone. Same window as fairness
fair_split                  The same beside thread 0 loading 8 bytes from 4      at least 0.9
                            bytes into each word over absent lines, so every
                            load crosses its word
fair_rare_misses            The same with one of thread 1's loads in 256 on a    at least 0.9
                            new absent line, alone and beside thread 0
                            streaming sequential misses
fair_lq_share               The same beside thread 0 streaming sequential        at least 0.9
                            misses, after a phase with thread 0 on misses alone
fair_seq_partner            The same with thread 1 loading doublewords in        at least 0.9
                            address order, one line in 16 new and absent, so
                            its other loads join the line's miss. Thread 1
                            must never be on misses
fair_lq_gaps                The same with thread 1 idle with no LQ entry for     at least 0.9
                            16 cycles every 400 loads, beside thread 0 loading
                            one doubleword per line over absent lines at fill
                            latency 100
fair_atomics_bank           The same as fair_atomics with every load of thread   at least 0.9
                            1 on word 0 of a line, the bank of every AMO
fair_fill_busy              The same with thread 1's loads all on bank 0 beside  at least 0.9
                            thread 0's sequential doubleword misses, where the
                            cache answers busy to every read on the bank of a
                            write or a strict-mode fill of its cycle
                            (``+knob_bank_conflict=1``) and spares the
                            shared-mode reads of fill cycles
fair_store_memset           The same as fair_atomics beside thread 0 storing     at least 0.9
                            doublewords in address
                            order over absent lines, where the cache answers
                            busy to every read on the bank of a line write it
                            may refuse (``+knob_bank_conflict=1``). In shared
                            mode that is only a read of the writing thread
fair_store_hits             The same beside thread 0 storing one doubleword per  at least 0.9
                            line at stride 64 over its warm pages
fair_lr_spin                The same with thread 1's loads all on bank 0 beside  at least 0.9
                            thread 0 running LR after LR to one word on bank 0
fair_atomics_both_other_*   Thread 0's AMOs completed in the window, all on      at least 23
                            bank 5, beside thread 1 running an AMO on bank 2
                            before every four loads on bank 5, over 3,000
                            cycles
fair_*_miss_picks           Picks of thread 0 in all but the atomics and LR      at least 1
                            tests, a crossing load counted twice, divided by
                            the whole periods of 16 cycles in which it has an
                            eligible load
fair_*_solo_rate            Thread 1's rate alone in each of the nine            none
fair_split_lost_per_16_*    Thread 1's loads lost beside crossing loads against  at most 1.040
                            its run alone, per 16 cycles of the window, with 8
                            loads allowed for the window's edges
flush_to_quiet_max_thread*  Most cycles from an interrupt to quiet over an       none
                            ``iss_sweep`` run of the thread, as defined under
                            interrupt sweep
flush_to_quiet_median_*     The median over the same run                         none
flush_to_quiet_max          Most cycles from an interrupt until the thread's     none
                            status shows no LQ and no SQ entry, with dispatch
                            held, over the interrupt sweep on both threads.
                            Entries in the operand drain hold and committed
                            stores still in the SQ count, the CSB does not
strict_trace_differences    Entries of thread 1's writeback and completion       0
                            trace (cycle from its start, ROB ID, data, cause)
                            that differ between its run alone and its runs
                            beside four kinds of thread 0 traffic (five
                            with ``+atomic_kind``), strict mode, summed over
                            the kinds. Any difference fails the test
strict_trace_atomics\_      Entries of the measured thread's trace (writebacks   0
differences_thread*         and completions with data, and taken notices) that
                            differ between its run alone and its two runs
                            beside the other thread's atomics. Any difference
                            fails the test
strict_load_to_use_thread*  Cycles from the base to the value of a lone hit of   exactly 5
                            the thread in strict mode, the smallest of 16, the
                            base with dispatch or 1 to 3 cycles late and in
                            cycles of both owners. A smaller value also fails
                            the test
split_load_to_use_hit       Cycles from the base to the value of a lone split    at most 4
                            load, warm lines and TLB, slowest of 27 (nine each
                            across a word, a line and a page)
split_load_*_half_miss      The same with only the first or only the second      aligned
                            half's line absent and a fill latency of 10,         miss
                            slowest of nine, against the median of nine misses
                            of an aligned load
==========================  ===================================================  ========

``latency`` run 2 trains the predictor with one violation before it measures.
On the RTL before the store-set timing change it measured 6 cycles for all nine
loads with no store named and for all nine with the named store resolved, and
the run failed. After merging that change it measures 4 cycles in both cases
and passes. In both builds each load on an unresolved named store waited for
the store's S3, took its data 4 cycles after the S3 (12 cycles after its own
base), caused no violation and was counted as a store-set wait, and
``storeset_flush`` passed with all 16 rounds killing the predicted load and 24
store-set waits counted. On the merged RTL we also ran ``latency`` 1, every
line of the loads-passing-stores list, ``strict_load_to_use``,
``split_latency`` and ``throughput``, which pass with the figures above.

The fairness test has seven runs: thread 1 measured beside thread 0 on misses
and the reverse (``+measured=0``), each with a fill latency of 1 cycle (the
shortest the model gives) and of 80 cycles (``+fill=80``), and thread 1 measured
with the core model committing 2, 8 and 16 cycles after writeback
(``+commit_delay``, the ``commit_delay`` knob, 1 in the other runs, which is
the shortest the model gives). Unlike the other measurements, a fairness ratio
or miss-thread pick rate under its target fails the run. Every phase with
misses also fails the run if the thread on misses holds more than 32 LQ
entries (``status_o``), its reserve and half the pool, in its measurement
window. Whether the thread on misses has an eligible load is read inside the
issue unit, because no port shows it.

The first eight ``fair_`` tests measure thread 1's loads-only stream in the same way,
and a ratio or pick figure under its target fails them too. ``fair_atomics``
and ``fair_atomics_bank`` also fail unless thread 0 completes at least 10 AMOs
in the window with two held pick cycles each, ``fair_rare_misses`` and
``fair_seq_partner`` fail if thread 1 counts as on misses in any cycle,
``fair_split`` fails if thread 1 loses more than one load in 16 cycles (8 loads
allowed for the window's edges), ``fair_lq_share`` fails unless thread 0 holds
17 to 32 LQ entries in a phase with thread 1 idle and at most 32 beside it,
``fair_lq_gaps`` fails if thread 0 holds more than 32, and ``fair_fill_busy``
fails if no read of the window is answered busy for a fill. Each has a run at
fill latency 1 and a second at fill latency 80, or for ``fair_lq_share`` at a
commit delay of 16. ``fair_lq_gaps`` has one run, at fill latency 100.

``fair_lr_spin`` measures thread 1 in the same way and also fails if the atomics
unit holds more than 5 pick cycles in 64 of the window, or if thread 0 completes
fewer than 10 LRs. ``fair_atomics_both`` has no solo phase. It fails if thread
0 completes fewer AMOs than one in 128 cycles of the window. Each has one run at
fill latency 1.

The pick figure counts whole periods of 16 cycles with an eligible load. A
window that opens with the debt bit of thread 0 set (read inside the issue
unit) counts one more pick, the second of the owed crossing pick that set it,
as the interface gives. Without it ``fair_split`` run 2 measured 0.995, 186
picks in 187 periods, because its pairs of picks fall 32 cycles apart and the
window opened just after one.

We ran every ``fairness`` and ``fair_`` run, ``throughput`` and ``latency`` on
the RTL with the miss score per MSHR and last line, the LQ headroom, the quiet
time after a busy answer to the other thread and the hold budget of the atomics (``make tb-build``, then
the test runner with ``--only``), and all 24 pass. The figures below are from
that run. On the same build we ran the rest of the top-level list as well, 132
runs in all, with the program traces built by ``make iss-traces``, and every
one passes, including ``atomic_replay`` run 1, which is still listed as known.
The replays of single programs, the two-LSU litmus runs and the unit
testbenches other than those of the issue unit and the atomics unit (seeds 1
and 3) were not run on it. An earlier build, whose
window did not yet count the debt bit, gave ``fair_split`` 1.005 and 0.995 of
its guaranteed picks and failed run 2. A build whose quiet count started on the
thread's own fills failed ``dr3_cap_oldest``, ``miss_same_line``,
``snoop_stages`` and ``snoop_head_cycle``, which pass on the final RTL.

* ``fairness``: beside the thread on misses the 2:1 stream keeps 0.997 to 1.005
  of its solo rate (1.503 to 1.509), the loads-only stream 0.969 to 0.977 in
  every pattern and the same-bank stream 0.937. The thread on misses takes at
  least 1.000 of its guaranteed picks (1.000 to 1.021 beside the loads-only
  stream) and holds at most 32 LQ entries.
* ``fair_atomics``: 0.971 and 0.991 beside ownership-miss AMOs.
  ``fair_atomics_bank``: 0.943 and 0.981 with every load on the AMOs' bank (86
  and 29 AMOs, 171 and 58 held cycles in the windows).
* ``fair_split``: 0.969 in both runs, one pick lost per 16 cycles (1.003 with
  the edges), and thread 0 takes 1.011 and 1.000 of its guaranteed picks, one
  pick more in each window than the earlier build counted.
* ``fair_rare_misses``: 0.970 and 0.997, and thread 1 is never on misses.
* ``fair_seq_partner``: 0.976 and 0.985, and thread 1 is never on misses.
* ``fair_lq_share``: 0.969 and 0.977, with thread 0 at 32 LQ entries beside an
  idle thread 1. ``fair_lq_gaps``: 0.984, thread 0 at most 32 entries.
* ``fair_fill_busy``: 0.977 and 0.983 of a one-bank solo rate of 1.000, with 52
  and 20 reads answered busy for a fill in the windows.
* ``fair_store_memset`` runs 1 and 2 and ``fair_store_hits``: 1.000 of a solo
  rate of 2.000.
* The thread on misses takes 1.000 to 3.709 of its guaranteed picks in the
  ``fair_`` runs that measure them.
* ``throughput``: 2.00 loads and 1.00 stores per cycle. ``latency``: 4 cycles
  for a hit and a full forward.

We ran the same list again, with the ``atomic_`` and ``b2_`` runs, on the RTL
with a hold budget per thread, only the SC exempt in the LR/SC hold and the
quiet masks gated by a ready load of the partner. All 34 runs pass, including
``atomic_replay`` run 1, and every figure above is unchanged.
``fair_atomics_both`` completes 187 AMOs of thread 0 in the window (375 held
cycles of both threads), and ``fair_lr_spin`` keeps 0.945 of the one-bank solo
rate with 166 LRs and 167 held cycles in the window. The issue unit testbench
and the atomics unit testbench at seed 1 pass on the same RTL. The issue unit
testbench's directed case of the per-thread budget fails on the RTL with one
shared budget. On the RTL before these fixes ``fair_lr_spin`` fails with 375
held cycles in the window, one per LR, while ``fair_atomics_both`` passes with
the same 187 AMOs, so it does not reach the case of a shared budget that never
refills.

``fair_fill_busy`` was not run on an RTL without the quiet time, so whether it
fails there is known only from the reasoning under Issue in the design notes
(a one-bank partner beside one fill in about 8 cycles).

We ran the ``fairness``, ``fair_``, ``snoop_``, ``random``, ``strict_``,
``mode_switch``, ``latency``, ``throughput`` and ``review_head_crossing`` runs
of the list (73 runs) on the RTL with the held head load ahead in shared mode,
the debt count and the issue unit's copy of the mode, with the testbench's
cache keeping the busy rules of the interface (``make tb-build`` without
coverage, then the test runner with ``--only``). All pass except
``review_head_crossing`` run 1, which is listed as known. The ``fairness``
figures are 0.997 to 1.006 for the 2:1 stream, 0.969 to 0.974 loads only and
0.937 to 0.938 on one bank, with 1.000 to 1.032 of the guaranteed picks on the
loads-only and one-bank streams. ``fair_seq_partner`` gives 0.985 and 0.976,
``fair_lq_share`` 0.969 and 0.976, and ``fair_fill_busy`` 0.970 and 0.978 with
no read answered busy and 429 and 38 reads of fill cycles spared. The other
``fair_`` figures are as above. A build that restarted the pick count with an
unowed head retry failed all seven ``fairness`` runs on the guaranteed picks
(0.82 to 0.99), and one with a debt bit instead of the count failed
``fair_split`` run 1 (206 loads lost, 195 allowed). ``snoop_head_shared`` was
not run on the RTL before the head went ahead. The issue unit testbench passes
on the final RTL with 912,835 checks, its directed head-retry case and its
random head loads included. On the RTL with the debt bit its model agreed with
every pick, and its fair-share checks, not yet written for a head retry,
failed 17 times in the directed case.

The issue unit testbench checks the same rules cycle by cycle against its
model, with crossing loads, the atomic's held cycle, fills and the banks of
both threads' atomic requests driven at random, and has directed cases for the
owed pick after 15 idle cycles, for the miss score (one miss in about 130
first-time loads never puts a thread on misses, two in a row do, replays do not
lower the score and ``miss_waiting`` keeps a thread on misses), for an owed
crossing pick followed by 31 cycles behind the other thread, for the held cycle
(nothing on pipe 0, pipe 1 off the atomic's bank, a pick of the atomic's thread
for the fair share), and for streams on one bank in which the thread not on
misses must keep 15 of every 16 cycles on pipe 0. The model also keeps the line
of each thread's last counted miss, the quiet count after a busy answer and
the hold budget, and compares the arm signal of both threads in every cycle. Its last
run passed with 933,391 checks and no failure, with 484 waits on the line
counted last, 20 cycles held to owed picks after a busy answer and 6,562
cycles with an atomic start refused.

The strict-mode comparison holds only while the models do not couple the
threads through anything the specification leaves to the cache. ``strict_trace``
therefore runs with these settings:

* a fixed walk latency of 6 cycles and a TLB of 3 entries per thread, so both
  threads take TLB misses
* a fixed fill latency of 10 cycles. Strict mode sends each thread's miss
  requests in its own slots, so with an even latency every fill done falls in
  its owner's slot parity and the single fill port never delays one thread's
  fill for the other's. The test fails if any fill done came later than due
* ``+knob_bank_conflict=1``, so a read answers busy on a bank that the write
  or a fill of its cycle takes. The cache is still allowed to do this, because
  in strict mode every access of a cycle belongs to its owner. The test fails
  if no read met a write or fill
* no random busy answers, evictions or L2 invalidations, and ``miss_ready_i``
  always high
* each thread on its own pages, thread 1's operands with dispatch (the
  late-operand ports are shared), and a core model without random stalls or
  flushes. Thread 0's late operands, flushes and interrupts are planned when
  its program is built, so no random choice during a run depends on it

Thread 1 runs one program of 400 random ops (loads, stores, fences, misaligned
and crossing accesses on a small hot set) five times. Every run uses fresh
pages holding copies of the first run's data and line states, the same ROB IDs
and PCs, an empty TLB and a cleared predictor, and starts in the same cycle of
the eight-slot frame of strict-mode atomic reads as the run alone, which is the
cycle after one of thread 1's slots. Thread 0 is idle in the first run, and starts 200
cycles ahead of thread 1 in the others with 4,000 ops of one kind:

* ``mixed``: random ops over 24 pages with a 3-entry TLB, fences, page and
  access faults, and 30 % of operands 1 to 12 cycles late
* ``misses``: every load on a new absent line, every fourth op a store to an
  absent line (ownership requests)
* ``passing``: a store whose base comes 6 to 14 cycles late, two loads of its
  word and one random op, repeated
* ``flushes``: random ops with a directed flush every 17 ops, an interrupt
  every 71 ops and 4 % faulting accesses

Each busy run must commit at least 200 ops of thread 0, the ``misses`` run must
make 150 miss requests and the ``flushes`` run must take 20 flushes and
exceptions. Thread 0 must still have work when thread 1 finishes. The slot
checks at the ports must find no mismatch.

With the slot alignment built, every strict-mode test of the list passes.
``strict_load_to_use`` measures five cycles on both threads, and
``strict_trace`` finds no difference in thread 1's trace.

``strict_mshr_wake`` and ``strict_miss_request`` cover the miss port, which
``strict_trace`` does not drive into these cases. In ``strict_mshr_wake`` 8
fills of thread 0 fall while thread 1's ninth miss waits for an MSHR, and in
``strict_miss_request`` 56 miss requests of thread 0 are refused while thread 1
runs. Thread 1's 29 writebacks are the same as alone in both. We have not yet
run these two tests on a build without the strict-mode wake-up rule, so it is
not shown that the first one fails there.

``strict_invalidation`` covers the invalidation port. In its second run 14
evictions of thread 0's lines follow ownership fills, and 8 of thread 1's
notices are taken within 4 cycles of such a fill. Thread 1's 522 trace entries
are the same as alone. The CSB proof shows that the ready is high for every line
other than the two heads' lines (``p_ready_other_line``), and fails on a copy
that holds the ready for every line. We have not run the test on a build with
the old hold, so it is not shown that the test fails there.

In ``strict_switch_lines`` the switch drops the lines of the shared page that
thread 0's fills had placed in thread 1's ways and keeps the other 32 in thread
0's ways, where thread 1's lookups do not see them. Thread 1 then makes the
same miss requests and the same trace as alone. The test has not been run on a
cache model without the strict-mode rules.

``strict_trace_atomics`` extends the comparison to atomics on both threads
and to either thread in the measured role (``+measured=N``). It uses the
settings of ``strict_trace``. Each thread has eight hot lines on its own pages
and a mix of LR/SC pairs with up to three plain ops between them (one SC in ten
on another word), lone SCs, AMOs of every function, word and double, with aq
and rl at random, and plain loads and stores that keep off the atomic's word,
every operand with dispatch. The measured thread runs 360 such ops three times
on fresh copies of its pages, with the same ROB IDs and PCs, each run starting
in the same cycle of the eight-slot frame in which strict-mode atomics read, and
the L2 invalidates one of its hot lines every 11 cycles of its run. The other thread
is idle in the first run, and starts 200 cycles ahead with 4,000 ops of the
same mix in the others, its hot lines warm with a notice every 9 cycles, then
absent with one every 5 cycles. Every notice goes out in the slots of the
thread whose ways hold its line. The measured thread's writebacks and
completions (cycle from its start, ROB ID, data, cause) and its taken notices
must be the same in all three runs. The run alone must have both successful
and failed SCs, and the other thread must dispatch at least 100 atomics and
take at least 20 notices. Run 3 (``+other_plain``) gives the other thread the
plain ops of its mix only, as a check that the models couple nothing else.

We ran the three runs on main's RTL, on the RTL with the reservation and
store-set timing changes merged, and on the RTL with one atomic sequencer per
thread in strict mode. With the single sequencer, run 1 (thread 1 measured)
found 4,094 differences on main's RTL and 4,167 after the first merges, and
run 2 (thread 0 measured) 4,267 and 4,321. Thread 1's first AMO completed
later beside thread 0's atomics than in cycle 45 of its run alone, and its SCs
succeeded 50 times and failed 32 times alone, and 41 and 41 times beside them.
Run 3 found no difference. On the RTL with the per-thread sequencers:

=============================  =========  ========  =============  ===========  ===========
Run                            Measured   Entries   Notices taken  SCs (ok,     Differences
                               thread     alone     alone          failed)
=============================  =========  ========  =============  ===========  ===========
``strict_trace_atomics`` 1     1          2,202     509            47, 35       0
``strict_trace_atomics`` 2     0          2,276     559            44, 33       0
``strict_trace_atomics`` 3     1          as run 1  as run 1       as run 1     0
(plain)
=============================  =========  ========  =============  ===========  ===========

In runs 1 and 2 the other thread dispatched 425 and 391 atomics and took 1,179
and 1,255 notices, and the measured thread's notices and SC outcomes were the
same in all three runs.

Interrupt sweep
---------------

A program must give the same results wherever an asynchronous interrupt lands.
``iss_sweep`` checks this on a compiled program trace. The swept thread runs a
stretch of its program around a call and its return, and the other thread runs
its own program from the start. We make one run for every cycle of a window,
each with one interrupt of the swept thread in that cycle. The interrupt
flushes every uncommitted op of the thread, as the core model's interrupt does,
and the thread dispatches again from the flushed op.

The window is taken from the calls and returns in the trace. The test picks the
first call, in the order of returns, whose callee runs 150 to 260 memory ops
(``+span_min``, ``+span_max``), calls on its own, and both stores and loads. In
the compiled programs these are mostly the saves of ``ra`` and the callee-saved
registers and the loads that write them back before each return. The window
ops run from two ops before the call to two ops after the return. In cycles,
the window runs from the dispatch of its first op to the commit of its last op
in a reference run without an interrupt. Each run starts 12 ops before the
window and ends 12 ops after it, with memory as the trace has it at the first
op (its initial doublewords and every earlier store).

Every run starts from a reset of the block with the same memory, line states,
empty TLBs and generator state, so it repeats the reference run exactly until
its interrupt. The test checks that every writeback and completion of both
threads before the interrupt equals the reference run's in cycle, ROB ID, data
and cause. The other thread's program is cut four ops after the last one it
dispatches by the end of the window, so it runs through the whole window and
stops soon after. Every dispatch of the reference run counts here, because an
op that a replay dispatches again after the window end was first dispatched
before it. The cache model keeps its random busy answers, misses,
evictions and invalidations, and the core model its random stalls and late
operands, but no flush other than the interrupt.

After each run:

* every load value has matched the reference model and the trace at commit,
* the block is quiet, with every committed store written to the cache once,
* memory equals the reference model's, and each thread's pages hold what the
  trace's stores leave in them,
* the interrupt has landed exactly once, in its planned cycle, and the other
  thread has not been flushed.

Flush-to-quiet
~~~~~~~~~~~~~~

The swept thread holds dispatch from the interrupt until it is quiet. For an
interrupt in cycle F, flush-to-quiet is Q - F, where Q is the first cycle after
F in which ``status_o`` of the thread shows zero LQ, SQ and waiting-load
counts. With dispatch held these counts can only hold killed ops, killed
entries in the operand drain hold, and committed stores not yet moved to the
CSB. The port does not tell the last apart from killed stores, so the figure is
an upper bound for the killed ops alone. CSB and MSHR entries do not count,
because a flush never frees them. The port checks fail a run in which a killed
op is written back or completes after F. A run whose thread is not quiet 200
cycles after F fails.

Results
~~~~~~~

Both runs of ``dv/tests/tests.txt`` sweep the ``calls`` program beside
``list``. The window is the call to ``fibonacci`` at pc ``0x10150`` before
trace op 16 and its return before op 220, with 102 stores and 102 loads of
saved registers on the stack between them. Each run executes trace ops 2 to
233. The two runs take about 90 s of one core together.

=====================  ==============  ============  ======  =================  ====================
Run                    Swept thread    Window        Runs    Flush-to-quiet     Without a killed op
                                                                                waiting for an operand
=====================  ==============  ============  ======  =================  ====================
``iss_sweep.1``        0               cycles 9-237  229     max 39, median 34  48 runs, max 30,
                                                                                median 4
``iss_sweep.2``        1               cycles 6-215  210     max 34, median 34  20 runs, max 4,
                                                                                median 3
=====================  ==============  ============  ======  =================  ====================

These figures were taken before loads passed stores. On the present build
``iss_sweep.1`` gives the same maximum and median for thread 0.

``iss_sweep.2`` stopped at the interrupt 217 cycles after the reset, because
thread 0's writebacks before it differed from the reference run. The block was
not at fault. In the reference run (window cycles 6 to 224) a replay of
thread 0 flushed in cycle 222 and dispatched ops 224 and later again, and the
test cut thread 0's program by the latest dispatch of each op. Ops 234 and 235,
which the reference run had dispatched in cycle 209, were cut, so from that
cycle the runs drew different random stalls and commits than the reference
run. Every load value still
matched the reference model and the trace. The cut now counts every dispatch,
and ``iss_sweep.2`` passes all 219 runs of its window (flush-to-quiet max 34,
median 34).

Every interrupt killed ops, 36 on average in the first run and 41 in the
second. Most of them killed an op still waiting for a late operand, so the
median is the 32-cycle operand drain hold and two cycles more. The test prints
the last column as a note, for information.

Settings
--------

The binary is built by ``make tb-build`` with Verilator ``--binary --timing
--assert`` and ``--x-assign unique --x-initial unique``. Every run in the list
adds ``+verilator+rand+reset+2 +verilator+seed+N``, so state the design does
not reset starts random, and every RTL assertion is live. ``make tb-test`` runs
the list with ``run_tests.py``. A run passes only with its ``TEST PASSED``
line and exit status zero. A crash, a time-out (600 s, raised from 300 s when
the build gained coverage), an assertion error, a missing line or a ``MISSED``
target is a failure. A run named in ``dv/tests/known_issues.txt`` gives the
failure it is expected to show, a regular expression between slashes that must
match the whole failure reason (the ``TEST FAILED`` line, the time-out or the
exit status with its first error). A run that fails that way counts as
``KNOWN`` and does not fail the suite. Any other failure of the run counts as
a failure, and a listed run that passes is reported so that its line can go.

Coverage
--------

The top-level testbench build counts line and branch coverage of the RTL
(Verilator ``--coverage-line``) and the hits of its cover properties
(``--coverage-user``). The testbench and the proof checks bound into the units
are not instrumented (``dv/tb/coverage.vlt``). Every top-level run of
``make test`` writes its own data file to ``tb/coverage`` in the build folder,
and ``make coverage`` merges them with ``verilator_coverage``, keeps the
records of ``rtl/`` and reports each file and the total with the tool's own
summary. The unit testbenches, the two-LSU testbench and the mutant builds are
not instrumented, so their runs add nothing to the figures.

The figures are Verilator's. A line point is a block of statements and a
branch point is one arm of an ``if`` or a ``case``. They
are counted per instance, so a point of a load pipe counts twice, once for each
pipe.

``make coverage`` fails when:

* line or branch coverage of the RTL in total is under 90% and
  ``dv/tests/known_issues.txt`` has no ``target coverage`` line giving the
  figure
* a cover point of the table below is missing from the build
* a cover property of the RTL, listed below or not, is never hit and has no
  ``target cover.UNIT.NAME`` line in the known issues

Exclusions
~~~~~~~~~~

Code between ```ifndef SYNTHESIS`` and its ```else`` or ```endif`` is left out of
the figures, because it holds the assertions and their helper registers, which
are not built into the chip. Any other line is left out only through
``dv/tests/coverage_exclusions.txt``, a line each with its reason. The list is
empty today.

Cover points
~~~~~~~~~~~~

The cover points of this plan are the cover properties of the units' assertion
sections. Each one marks a corner that a test of the list above is meant to
reach, and the report gives its hits summed over the instances.

===================  ======================================================================
Unit                 Cover points
===================  ======================================================================
``blsu_load_pipe``   ``c_snoop_cancel_p2`` ``c_snoop_cancel_p3`` ``c_snoop_head_kept``
                     ``c_split_wb`` ``c_split_second_fault`` ``c_split_forward_second``
                     ``c_split_wait_second`` ``c_forward_sq`` ``c_forward_csb``
                     ``c_wait_fwd_data`` ``c_wait_partial`` ``c_wait_no_mshr``
                     ``c_tlb_wake_seen`` ``c_kill_p3`` ``c_kill_hold``
                     ``c_tlb_wake_in_hold`` ``c_keep_wb`` ``c_keep_second_wb``
``blsu_sta_pipe``    ``c_tlb_miss_wake_seen`` ``c_misaligned`` ``c_first_half``
                     ``c_second_fault`` ``c_split_resolve`` ``c_back_to_back``
                     ``c_resolve_back_to_back``
``blsu_lq``          ``c_wake_at_result`` ``c_snoop_request`` ``c_snoop_beats_violation``
                     ``c_violation_beats_snoop`` ``c_snoop_commit_skipped``
                     ``c_snoop_head_kept`` ``c_snoop_l2`` ``c_snoop_eviction``
                     ``c_snoop_write`` ``c_violation`` ``c_violation_dropped``
                     ``c_violation_several`` ``c_operand_drop`` ``c_head_hold_started``
                     ``c_head_crossing_second_fill`` ``c_head_busy_half_wait``
                     ``c_head_hold_lapsed_wait`` ``c_head_lapse_notice``
``blsu_lq_entry``    ``c_drain_end`` ``c_kill_flight`` ``c_kill_wait`` ``c_store_wait_end``
                     ``c_kill_marked``
``blsu_sq``          ``c_xfer_second_half``
``blsu_sq_entry``    ``c_drain_end`` ``c_kill_flight`` ``c_kill_no_data`` ``c_tlb_wake``
                     ``c_split_translated``
``blsu_sq_forward``  ``c_forward_second_half``
``blsu_storeset``    ``c_train_merge`` ``c_group_store_named`` ``c_release_hides_store``
                     ``c_killed_store_lane`` ``c_interval_clear``
``blsu_csb``         ``c_merge`` ``c_merge_when_full`` ``c_both_request`` ``c_refused``
                     ``c_inval_held``
``blsu_ownership``   ``c_fill_in_grant_cycle``
``blsu_miss``        ``c_same_cycle_merge`` ``c_join`` ``c_three_alloc`` ``c_upgrade``
                     ``c_quota_refusal``
``blsu_atomic``      ``c_sc_fail`` ``c_miss_retry`` ``c_both_wait_fill``
                     ``c_both_eligible`` ``c_kill_armed``
``blsu_csr``         ``c_mode_switch`` ``c_pending_blocked`` ``c_counter_clear_with_event``
``blsu_top``         ``c_inval_head_held``
===================  ======================================================================

Results
~~~~~~~

We measured the RTL with the head-load hold on one build, with every top-level
run of ``dv/tests/tests.txt`` (134 runs) and the 18 program replays, and
merged the data of the 145 runs that write it with ``make coverage``'s script.
Every run passed except the 7 listed as known issues and ``snoop_head_join``,
which failed in its own test code. The data of the six new directed runs is
from a later build with the same RTL, on which all six passed, after that fix
and the second order of ``violation_with_snoop``. ``make coverage``'s script
passes on the merge:

=======================  ================  ================
File                     Lines             Branches
=======================  ================  ================
``blsu_alloc_queue.sv``  98.0% (49/50)     100.0% (40/40)
``blsu_csr.sv``          100.0% (28/28)    92.9% (26/28)
``blsu_sq_entry.sv``     88.2% (15/17)     100.0% (36/36)
total                    99.5% (612/615)   99.7% (626/628)
=======================  ================  ================

Every other RTL file is at 100% in both. The points not reached are:

* the capped-pool credit of the SQ allocation queue (the LQ queue reaches it)
* a zero written to an MSHR quota or a replay cap, which reads back as 1
* the empty ``default`` arms of two ``case`` statements of the SQ entry, which
  cannot be reached and are not excluded

Four cover points were never hit by the earlier list. Each now has a directed
run:

* ``blsu_atomic.c_kill_armed`` by ``atomic_kill_armed``. The core model never
  flushes an atomic at the head by interrupt or mispredict before it has
  completed, so only a directed flush in an armed cycle reaches the point.
* ``blsu_csr.c_counter_clear_with_event`` by ``csr_clear_event``. The ``csr``
  test clears its counter only once the block is quiet.
* ``blsu_lq.c_violation_beats_snoop`` by ``violation_with_snoop``.
* ``blsu_miss.c_three_alloc`` by ``miss_all_alloc``. The point needs every
  requester of the miss table in one cycle, which has been four (both load
  pipes, the CSB and the atomics unit) since the atomics unit got its own
  port, so the name counts one less than it checks.

In that merge the four points were hit 8, 1, 2 and 1 times, and the new
``c_head_hold_started`` and ``c_inval_head_held`` 4,446 and 146 times. Their
``target cover`` lines have left the known issues.

``blsu_lq.c_snoop_beats_violation`` is no longer hit by the rest of the list,
because the random runs that used to reach it by chance no longer do with the
hold. The rounds of ``violation_with_snoop`` with the noticed load older than
the violating one reach it on purpose (2 hits).

The instrumented build needs more CPU time per run. ``random.1`` took 17.1 s
of CPU against 7.6 s for a build without coverage and without the proof checks,
so the run time-out was raised to 600 s.

Mutants
-------

A mutant is a deliberate test bug, one RTL line changed in a scratch copy to
show that a named test notices the change. The RTL itself is never changed.
We keep 30 of them in ``dv/mutants/mutants.tsv``, half in control logic and
half in datapath, and ``make mutants`` runs every one against its test.

Draw
~~~~

``dv/mutants/draw.py`` lists the candidate lines of every unit (each
``rtl/*.sv`` file except the package). A candidate is a one-line assignment or
``if`` condition outside the assertion code, whose text occurs once in its
file and contains something the operator list can change. A line is control
when it is an ``if`` condition, a constant flag, a logical ``&&`` or ``||``,
or when its target names state, a valid, ready, request, grant, enable,
select, counter, credit, pointer, flush or handshake signal. Every other line
is datapath.

For each kind the script shuffles all candidates once with ``shuf`` and takes
them in that order until every unit has its share, which is the kind's count
split over the units in proportion to their candidates (largest remainder).
The fault of a line is then drawn the same way from all the faults the
operator list gives for it. The random source is the GNU coreutils recipe for
a repeatable ``shuf``, an AES-CTR stream of zeros keyed by the seed text, and
the table header records the command and the seed. The first draw was::

   dv/mutants/draw.py --seed blsu-mutants-1 --control 15 --datapath 15

==================  =========================================================
Operator            Change
==================  =========================================================
and_to_or           ``&&`` to ``||``, and or_to_and the reverse
eq_to_ne            ``==`` to ``!=``, and ne_to_eq the reverse
lt_to_le            ``<`` to ``<=``, le_to_lt, gt_to_ge and ge_to_gt alike
add_to_sub          binary ``+`` to ``-``, and sub_to_add the reverse
bit_and_to_or       binary ``&`` to ``|``, and bit_or_to_and the reverse
constant_swap       ``1'b0`` to ``1'b1`` or back
drop_not            a ``!`` or ``~`` removed
drop_term           one operand of an ``||``, ``&&``, ``|`` or ``&`` removed
off_by_one          a decimal constant (count, bound or index) raised by one
invert_condition    an ``if`` condition negated
==================  =========================================================

Table
~~~~~

The table is tab-separated, one row per mutant: id, RTL file, the line as
written (old), the faulty line (new), control or datapath, operator, the test
that must fail, and a waiver reason or ``-``. A test is ``unit NAME SEED`` for
a unit testbench or ``NAME SEED PLUSARGS`` as in ``dv/tests/tests.txt``. The
test was chosen for each row by reading the line, and the table was committed
before any mutant was run.

Rows never change their fault. A row leaves only when its mutant does not
build or its line is gone from the RTL, and it stays in the header as a
comment line that starts with ``# removed`` and holds the id, file, old text
and reason, separated by tabs. When a unit loses rows, the script draws
replacements for that unit only, with a new seed, and appends them with fresh
ids::

   dv/mutants/draw.py --seed blsu-mutants-2 --units blsu_lq.sv --control 1 --datapath 0

The new draw skips lines already in the table or removed from it. Its command
is added to the header, and the test of each new row is filled in by hand.

A unit's share joins CI in the change where the unit's own tests first pass.
Every unit of the present draw runs in a passing unit or top-level test, so
all 30 rows are in CI.

Schemata build
~~~~~~~~~~~~~~

A build of the top-level testbench is dominated by its C++ compile, so 30
builds do not fit in CI. ``dv/mutants/run.py`` builds once instead:

#. Each row's old text must match exactly one line of its file. Otherwise the
   run stops and names the row, which is then removed as "line gone".
#. Each mutant alone is applied to a plain copy of the RTL and checked with
   ``verilator --lint-only`` and ``slang``, with the line's unit as top. A
   mutant with an error is reported as not built and fails the run until its
   row is removed.
#. One copy of the RTL gets every built row at once. The expression of the
   line becomes ``(blsu_mutant_pkg::selector == 32'dN) ? (new) : (old)``, and
   ``blsu_mutant_pkg`` sets ``selector`` from ``+mutant=N`` when the
   simulation starts. Selector 0 is the unmutated design.
#. ``make mutant-sims`` builds the unit testbenches and ``tb_sim`` that the
   table names from that copy, with the project's own rules and Verilator
   flags.
#. Every named test runs once with ``+mutant=0`` and must pass, which shows
   that the copy behaves as the RTL. Then every mutant runs its test with its
   selector. All runs go through ``run_tests.py``, in parallel, with its
   time-out and pass rules.

A mutant is killed when its test fails by a check of the testbench, an RTL
assertion or the cycle watchdog. A wall-clock time-out and a build error are
never a kill. The run prints one line per mutant (killed, survived, waived,
not built, no result) and a total, and exits nonzero for a survivor that is
not waived, a mutant not built, a run without result, or a failing run of the
unmutated copy. At most two rows may be waived, each with its reason in the
table. A survivor gets a new test or check that kills it, or a proof with
``eqy`` on its unit that the fault is equivalent, recorded here.

Running
~~~~~~~

``make BUILD=build mutants`` runs the whole campaign into
``build/mutants`` (``TB_JOBS`` parallel runs, ``TB_TIMEOUT`` seconds each).
The copy is ``build/mutants/schemata/rtl``, the single-mutant copies are in
``build/mutants/alone`` and the run logs in ``build/mutants/logs``. A single
mutant can be rerun by hand, for example
``build/mutants/unit/lq/sim +seed=1 +mutant=3``.

Results
~~~~~~~

All 30 mutants of the first draw built and were killed, and every named test
passed on the unmutated copy.

====  =================  =========  ================  ==================  =================================
Id    Unit               Kind       Operator          Test                Caught by
====  =================  =========  ================  ==================  =================================
1     sta_pipe           control    constant_swap_0   reset 1             SQ assertion a_write_flight
2     issue              control    bit_and_to_or     unit issue          assertion ResultThreadMatches
3     lq_entry           control    drop_term         unit lq             LQ assertion a_pick_ready
4     load_pipe          control    constant_swap_0   miss 1              load value against the model
5     load_pipe          control    constant_swap_0   reset 1             valid output high in reset
6     sq_entry           control    constant_swap_1   unit sq             SQ assertion a_pick_ready
7     csr                control    ne_to_eq          csr 1               no credit after reset
8     alloc_queue        control    bit_or_to_and     pool_borrow 1       assertion HeldCountMatches
9     sq                 control    invert_condition  unit sq             SQ assertion a_commit_store
10    miss               control    constant_swap_1   miss 1              MSHR assertion a_grant_names_entry
11    lq_entry           control    and_to_or         unit lq             pending vector check
12    csb                control    constant_swap_1   csb_order 1         CSB assertion a_stores_conserved
13    sq_entry           control    drop_term         unit sq             SQ assertion a_pick_ready
14    lq                 control    drop_term         unit lq             late base check
15    csb                control    constant_swap_1   random 18 strict    invalidation taken before retry
16    issue              datapath   bit_and_to_or     unit issue          assertion PickReady
17    alloc_queue        datapath   off_by_one        pool_borrow 1       allocation of a held LQ entry
18    lq                 datapath   sub_to_add        unit lq             VA check, negative immediate
19    pick_oldest        datapath   drop_term         unit sq             assertion a_one_source
20    load_pipe          datapath   and_to_or         random 1            load value against the model
21    alloc_queue        datapath   bit_and_to_or     random 11 strict    allocation of a held LQ entry
22    sq_forward         datapath   bit_and_to_or     unit sq             forwarding search check
23    alloc_queue        datapath   sub_to_add        pool_borrow 1       assertion PoolFreeNotNegative
24    csb                datapath   off_by_one        csb_order 1         line write check
25    issue              datapath   eq_to_ne          unit issue          assertion PicksOnDifferentBanks
26    issue              datapath   drop_term         unit issue          assertion SecondWinnerOnehot
27    sq                 datapath   add_to_sub        unit sq             event counter check
28    age_matrix         datapath   drop_term         unit issue          age matrix check
29    find_first         datapath   constant_swap_0   pool_borrow 1       allocation of a held LQ entry
30    lq                 datapath   eq_to_ne          unit lq             count check
====  =================  =========  ================  ==================  =================================

Mutant 15 survived its first test, ``r5_ownership_hold``. It clears the
ownership hold in the cycle it should start, so the invalidation port is held
only in the fill cycle. In that test one thread writes at a time, its retry
always goes out in the cycle after the fill, and the invalidation taken in
that cycle is not early. The hold matters only when the retry is delayed. In
strict mode the write port alternates between the threads, so a retry can
wait for its thread's slot. We added the run ``random 13 +profile=strict
+knob_inval_after_own=1000``, which gives every ownership fill an L2
invalidation of its line, to ``dv/tests/tests.txt`` and named it in row 15. It
passes on the design and fails on the mutant in its first ownership fill. No
row is waived and no equivalence proof was needed.

Once the testbench's cache presented strict-mode notices only in the slots of
the thread whose ways hold the line, that run no longer killed the mutant: the
notice after the fill is withdrawn in the other thread's slot and comes back in
the cycle of the retry. A second run, ``r5_ownership_busy`` (thread 1's hitting
stores share the write port in shared mode), did not kill it either, because
the alternating port always grants the waiting head first. Row 15 now names
``random 18``, the strict run with the knob ``notice_any_slot``, with which the
cache keeps a notice presented outside its slot, as a cache breaking the slot
rule would. The block's data must stay right with such a cache, and the hold
after the fill is what keeps the retry's line.

Row 15 left the table when the CSB's hold moved into ``blsu_ownership``, the
module that the CSB and the atomics unit share. The draw with the seed
``blsu-mutants-4`` gave the CSB row 36 in its place (``merge`` taking ``||``
for ``&&``). Built alone into a copy of the RTL, it fails ``csb_order`` 1 on the
CSB assertion ``a_stores_conserved``, and the unmutated build passes that run.
The whole campaign was not run again after this change.

The campaign was measured with ``time make BUILD=/tmp/mutants-build JOBS=3
TB_JOBS=3 mutants`` from an empty build folder, on a shared 8-core machine at a
load average of 20 to 36. It took 26 min 4 s of wall time and killed all 30
mutants, and the unmutated copy passed its 11 named tests.

=============================================  ===========
Step                                           Wall time
=============================================  ===========
table checks and the 30 single-mutant checks   2.5 min
schemata build (unit testbenches and tb_sim)   22.7 min
41 runs (11 unmutated, 30 mutants)             0.9 min
=============================================  ===========

The build of ``tb_sim`` alone took 1,364 s of Verilator wall time, nearly all
of it C++ compile, so on CI the step costs about one more top-level
testbench build. The time on an idle machine was not measured. Object files
are not shared with the build of ``make test``, because ccache is not part of
the CI image.

Two-LSU testbench
-----------------

``tb_mp`` holds two ``blsu_top`` instances on one clock and reset. Each has
its own core model (two harts), TLB model, register port and L1 model, built
from the classes of ``tb_pkg``, and both L1 models sit on one L2 and
directory model (``tb_directory``). Hart ``h`` is thread ``h % 2`` of LSU
``h / 2``, so harts 0 and 1 share LSU 0 and harts 2 and 3 share LSU 1. Every
port check of the single-LSU testbench runs on both instances, and the end of
a test checks that both blocks go quiet with every committed store written
and the load and dropped-operand counters equal to the testbench's counts.

Coherence model
~~~~~~~~~~~~~~~

The L1 line states absent, readable and writable are the MSI states. Line
data lives in the L2, and an effective line write goes to the L1 copy and the
L2 in the same cycle. The directory serves the requests for one line in the
order it took them, which gives a single write order per line:

* A miss request waits its random fill latency (2 to 20 cycles in the litmus
  runs) and then starts at the L2.
* A read request takes the line from an L1 that holds it writable. An
  ownership request takes it from every other L1 that holds it.
* Each of these L1s gets an L2 invalidation on its invalidation port after a
  random delay of 0 to 12 cycles, held until ``inval_ready_o``, and the line
  leaves that L1 in the cycle after the notice is taken.
* The fill done is presented only once every such copy is gone, and a later
  request for the line starts only after that fill.

The port has no downgrade, so a read request invalidates a writable copy
instead of making it readable. The L1 models keep their random evictions
and L2 invalidations of present lines, and the directory adds L2
invalidations of the lines under test at 15 per mille and cycle. A notice
whose line has already left the L1 is dropped, so no absent line is
reported. The testbench fails if a line is ever writable in one L1 and present
in the other, or if an ownership fill would find another copy.

The ``snoop`` profile (``+profile=snoop``) raises the notice traffic. The L1
models evict at 20 and invalidate at 10 per mille a cycle, as in
``snoop_random``, and the directory sends L2 invalidations of the lines under
test at 40 and evictions of them at 20 per mille a cycle
(``+knob_focus_inval``, ``+knob_focus_evict``). Random evictions spread over
every present line, most of them left from earlier iterations, so only the
directory's notices keep hitting the lines under test.

Every effective line write of both blocks is recorded with its hart and
cycle (``blsu_ref_cache_write``) in one global order, whose order per line is
the directory's, and every committed op of harts 0 to 3 with the value the
design returned and its commit cycle (``blsu_ref_execute``). The RVWMO
checker reads these records at the end of every run, after the quiet and
counter checks, and a violation fails the run with the ops involved and
their cycles. The locations of every litmus iteration get their initial
values before the first op, so a run is one epoch with one coherence order
per byte. With shared memory a load can have more than one legal value, so
the core models do not compare load values with the sequential model.

Litmus suite
~~~~~~~~~~~~

Each test is a text file in ``dv/tests/cases/litmus`` that the testbench
reads at run time (``+litmus=PATH``). Lines hold one keyword each, and ``#``
starts a comment:

===========================  ==========================================================
Line                         Meaning
===========================  ==========================================================
``name NAME``                test name in the output
``locations x y``            locations of the test, initial value 0
``init x=5``                 another initial value
``harts 0 2``                hart of each litmus thread, in thread order
``final x``                  locations whose final value belongs to the outcome
``thread N``                 starts the program of thread N, threads in order from 0
``ld REG LOC``               8-byte load into a register of the thread
``sd LOC VALUE``             8-byte store of a decimal value
``fence PRED SUCC``          FENCE with sets made of ``r``, ``w``, ``i`` and ``o``
``fence.tso``                FENCE.TSO
``amoadd.d REG LOC VALUE``   8-byte AMO of any function (``amoswap``, ``amoor`` and so
                             on), its old value into the register
``lr.d REG LOC``             8-byte LR into the register
``sc.d REG LOC VALUE``       8-byte SC, its result into the register. The value can be
                             ``r0+1``, an earlier register of the thread plus a constant
``counter LOC``              forbids a final value other than the initial value plus
                             the successful SCs to the location, which must be final
``forbid TERMS``             an outcome that RVWMO forbids, one line per outcome
``forbid none``              RVWMO allows every outcome
``relaxed TERMS``            an allowed outcome whose count is reported
===========================  ==========================================================

An atomic keyword may end in ``.aq``, ``.rl`` or ``.aqrl``. A term is
``1:r0=1`` for a register of a thread or ``x=2`` for a final value, and an
outcome holds when all its terms do. ``+harts=01`` moves the threads of
a test onto other harts without editing the file.

A run has 200 iterations (``+iterations``). Each iteration takes fresh lines
for its locations, on shared pages that every hart maps at the same virtual
address, at a random word of the line. Every fresh line starts absent in both
L1s, readable in a random set of them, or writable in one, so loads and
stores meet hits, read misses and ownership misses. The programs are added to
the harts' programs, and each hart starts after a random skew of 0 to 24
cycles (``+skew``). The core models keep their random dispatch stalls, late
operands, commit delays and flushes. An iteration ends when every hart of the
test has committed its ops, every committed store is written and no miss is
outstanding. The outcome is then taken from the committed load values and the
L2.

An iteration fails at once if a register or final value is neither the
initial value nor a value the test stores there. At the end the run prints
every outcome seen with its count, marking forbidden ones, and the count of
each forbidden and relaxed outcome. It fails if any forbidden outcome was
seen, naming the first iteration and its outcome.

The summary line also gives how many of the allowed outcomes were seen. An
allowed outcome is a combination of values that no forbid line names, where a
register holds the initial value or a value the test stores to its location,
and a final location holds a value stored there. The allowed outcomes never seen follow on a
second line. The runner copies both ``LITMUS`` lines of each run into its
output, for example::

  LITMUS mp iterations 200 outcomes 3, allowed outcomes seen 3 of 4
  LITMUS mp allowed, not seen: 1:r0=1 1:r1=0

The two-thread tests use harts on different LSUs. WRC puts its writer and its
last reader on LSU 0 and the middle hart on LSU 1, and IRIW has one writer on
each LSU with a reader beside each. Same-LSU runs of some tests are listed
with ``+harts=01``. Seven runs use the ``snoop`` profile: MP, SB, CoRR, WRC
and IRIW with fences, plain CoRR, and plain CoRR within one LSU.

===========  =================================================  ===============================
Test         Programs                                           Forbidden outcome
===========  =================================================  ===============================
MP           x=1, y=1 against loads of y, x                     flag seen, old data
SB           x=1, load y against y=1, load x                    both loads see 0
LB           load x, y=1 against load y, x=1                    both loads see 1
S            x=2, y=1 against load y, x=1                       flag seen and x ends 2
R            x=1, y=1 against y=2, load x                       y ends 2 and the load sees 0
2+2W         x=1, y=2 against y=1, x=2                          x and y both end 1
WRC          x=1, then load x, y=1, then loads of y, x          x and y seen 1, then x seen 0
IRIW         x=1 and y=1, read by two harts in opposite order   the two orders disagree
CoRR         x=1 against two loads of x                         1 then 0
CoWR         x=1, load x against x=2                            0, or 2 with x ending 1
CoRW         load x, x=1 against x=2                            1, or 2 with x ending 2
MP AMO       x=1, AMO y=1 with rl against AMO of y with aq, x   flag seen, old data
SB AMO       AMO x=1 with aq, load y against the mirror image   both loads see 0
CoRR AMO     AMO x=1 against an AMO read and a load of x        1 then 0
LR/SC count  four harts, two LR and SC increments of x each     x is not the count of successes
===========  =================================================  ===============================

The ``_fence`` variant of a test adds the fences named in its file, and the
``_tso`` variant puts FENCE.TSO in the same places where it orders the pair
(not in SB and R, because FENCE.TSO does not order a store before a later
load). The plain variants of MP, SB, LB, S, R, 2+2W, WRC and IRIW forbid
nothing and report how often the relaxed outcome appeared. The coherence
tests forbid their outcomes with and without fences.

Litmus results
~~~~~~~~~~~~~~

We ran the 40 lines of ``dv/tests/mp_tests.txt`` once, 200 iterations each,
through the test runner on the build with snoop replay. Every run passed. No
run showed a forbidden outcome, and the RVWMO checker found no violation in
any of them (40,800 ops and 17,000 writes in all, 600 to 1,600 ops a run, one
epoch each). Before snoop replay was built the same list showed forbidden
outcomes in 12 runs (MP, SB, R, WRC and IRIW with fences, MP and IRIW with
FENCE.TSO, CoRR plain and fenced, and MP, SB and CoRR within one LSU), which
shows that the suite sees the failures it is meant to see. A hand-edited copy
of the record log of ``corr`` (seed 123), with the second of two loads of one
hart changed from 1 to 0, fails ``rvwmo_test --log`` with one violation that
names both loads and their commit cycles (286 and 288).

The 14 runs with final values were run once more after a fix to the report,
which had counted the initial value as a possible final value, and gave the
same outcomes and RVWMO results. Every run saw at least two outcomes, so the
skew and the delays were left as they are. The ``snoop`` profile roughly triples the notices on the lines under
test (167 against 53 in ``corr``). The allowed outcomes that a run never saw
are these:

======================================  ==================================================
Runs                                    Allowed outcome not seen
======================================  ==================================================
MP, LB, S, 2+2W, WRC, IRIW, all plain   the relaxed outcome of the test
IRIW with FENCE.TSO                     two of the 15 (``2:r0=0 2:r1=1 3:r2=0 3:r3=1`` and
                                        ``2:r0=1 2:r1=0 3:r2=1 3:r3=1``)
WRC with fences, ``snoop`` profile      ``1:r0=1 2:r1=1 2:r2=1``, which the default run saw
======================================  ==================================================

The relaxed outcomes cannot appear in this design, because stores reach the
cache only after commit and in order and snoop replay keeps the loads of a
thread in order towards other harts. The other two are timing that 200
iterations did not hit.

Review rows reached through the ports
-------------------------------------

Seven rows of the review table had no run that reached their case. Each now has
a directed test, listed in ``dv/tests/tests.txt`` with one run. Each test shows
from the ports or from the testbench's own logs that it reached the case, and
fails when it did not.

==================  ====================================================================
Test                What it checks
==================  ====================================================================
c3_csb_fill_join    A load of one thread misses on line X and a store of the other
                    thread to X commits, the load kept off the ROB head by an older
                    store. The fill done of the load's MSHR is placed 1 to 10 cycles
                    after the commit. A CSB that joined the MSHR retries its write
                    before it asks for ownership, one that came after the fill asks at
                    once. The smallest offset that joins must follow one that does not,
                    which makes it the join in the fill cycle, for each thread as the
                    writer. A joined retry must come 1 to 4 cycles after the fill, a
                    notice of X due in the cycle after the fill must not be taken
                    before the retry, and every store must be written
f1_idle_partner     Thread 0 streams loads one line apart with a cache that answers a
                    read busy when a fill shares its cycle. Thread 1 runs 10 bursts of
                    24 loads on bank 0, each after 300 idle cycles with no LQ entry.
                    Thread 0's rate in the idle spans that open within 127 cycles of a
                    busy answer to thread 1 must reach 0.9 of its rate alone, and at
                    least 5 spans must open that way
f3_atomic_budget    Thread 1 runs an AMO on bank 2 between every 40 loads on bank 5,
                    dispatched faster than one pipe picks them. Thread 0 runs 120 AMOs
                    on bank 5. The testbench models one budget for both threads from
                    the held cycles seen at the read port. An AMO of thread 0 that
                    meets a ready load of thread 1 in its start cycle while that shared
                    budget is below full reaches the case. Its held cycle must come at
                    least 15 cycles after thread 0's last one, and at most one access of
                    thread 1 and 4 cycles after its own budget was full (32 cycles after
                    its last held cycle). At least 12 AMOs must reach the case
d8_head_flush       The head load misses and a directed flush kills it in the cycle
                    before its fill done or in that cycle, on both threads. A notice of
                    the line with another hart's write is due in the cycle after the
                    fill and must be taken in that cycle
a6_amo_late_base    An amoadd, an amoswap, an SC after an LR, or an LR whose base comes
                    16 cycles late, and a younger load of the same word with its base at
                    dispatch, the predictor off, on both threads. The load must be
                    written back before the atomic's S3 and named by a violation request
                    in the cycle after it, except behind an LR. The replayed load must
                    be written back after the atomic's commit with the value in memory
c9_mshr_wait_score  Thread 1 misses once in 256 loads with an MSHR quota of 1, and
                    writes a new line 32 loads before each miss, so the load waits for
                    an MSHR within quota. Thread 1 must never be on misses alone or
                    beside thread 0's miss stream, must keep 0.9 of its solo rate, and
                    its counter of MSHR waits must count at least 4 in the window. Fill
                    latency 80
d6_fill_notice      As ``review_head_join`` with the head's miss answer in the fill
                    cycle, in shared mode on both threads, and the cache presents a
                    notice of the line with another hart's write in the fill cycle
                    (``fill_notice`` of the cache model). The notice must not be taken
                    in the fill cycle nor before the cycle after the retry's P3, and the
                    head must write back within 4 cycles of the fill
==================  ====================================================================

We ran the seven tests once on the present RTL, on a top-level build without
coverage (``make tb-build TB_COVERAGE=``, then the test runner with ``--only``).
All seven pass:

* ``c3_csb_fill_join``: the CSB's write goes out 2 cycles after the store's
  commit and is answered not writable in the next cycle, and its miss reaches
  the miss table in the cycle after that answer.
  Offsets 1 to 3 put the fill before that cycle and never join, and offsets 4
  to 10 join, for both threads as the writer. At offset 4 the join falls in the
  fill cycle, and the retry follows one cycle after the fill and the notice one
  cycle after the retry. Every store is written once and the memory matches the
  model.
* ``f1_idle_partner``: thread 0 runs 0.333 loads per cycle alone, 0.065 beside
  the bursts and 0.334 in the idle spans after a busy answer (2,664 cycles),
  1.005 of its solo rate. 9 of the 10 spans open within 127 cycles of a busy
  answer to thread 1.
* ``d8_head_flush``: after a kill in f-1 the notice is taken in f+1, after a
  kill in f it is taken in f+2, in all 8 rounds. We read "a flush of the load
  ends the hold in the next cycle" as the retry's end is read, with ready low
  through the cycle after the kill, which is what the design notes give for the
  kill of the entry.
* ``a6_amo_late_base``: each amoadd, amoswap and SC names the passed load in
  the cycle after its S3 (12 requests), the replayed load writes back after the
  atomic's commit with the new value, and no load behind an LR is named.
* ``c9_mshr_wait_score``: 15 waits for an MSHR within quota in the window,
  thread 1 never on misses, 1.002 of its solo rate, and thread 0 takes 5.05 of
  its guaranteed picks.
* ``d6_fill_notice``: every notice of the 12 rounds is presented in the fill
  cycle and taken 3 cycles after the retry's read, and the head writes back 4
  cycles after the fill.
* ``f3_atomic_budget``: every one of the 119 AMOs of thread 0 after the first
  starts beside a ready load of thread 1 on its bank while the testbench's
  shared budget is below full. Their held cycles are at least 18 cycles apart
  and none comes later than the cycle its own budget is full. The longest
  access of thread 1 takes 7 cycles from its held cycle to its completion.

An earlier version of ``f3_atomic_budget`` ran 6 loads of thread 1 per AMO and
started its counts after thread 1's first loads, and saw no contested start.

Crossing head loads
-------------------

Six directed tests put a crossing head load where its kept half meets a flush
of younger ops, where the other thread moves its unkept line in strict mode,
where its retry keeps the half on the filled line while the other half is
answered busy, and where its retry misses on one half while the filled half is
answered busy, in either mode. Each shows from the ports that it reached its
case, and fails when it did not. Lines A and B below hold the load's first and
second half unless the row says otherwise.

======================  ====================================================================
Test                    What it checks
======================  ====================================================================
head_kept_flush         Thread 0's load reads behind an ALU op at the ROB head, misses on A
                        and hits on B. A notice then takes B, the load becomes the head, and
                        its retry after the fill of A hits on A and misses on B. A directed
                        flush of the four loads behind it falls 1 to 8 cycles after the fill
                        of A, so in one round it falls in the P3 cycle of the retry. A notice
                        then takes A, and B is filled. The load must make no miss request
                        for A after that P3 cycle and must write back with the model's value
                        by 6 cycles after the fill of B (5 in strict mode, run 2 with
                        ``+strict``). The thread's last load that kept a half lies 160 ROB
                        IDs back in every round. In the first round it is a head load that
                        keeps its first half under a notice of that line, with the same
                        checks
head_strict_refill      Strict mode. Thread 1's load on a page that thread 0 maps as well
                        reads behind an ALU op, hits on A and misses on B, and a notice
                        taken 1 to 3 cycles after the read takes A. The load becomes the
                        head, and its retry after thread 1's fill of B misses on A and is
                        answered busy on B, so it keeps nothing and waits on A. Thread 0
                        then misses on B, and its fill, which moves B to thread 0's ways,
                        is placed from 6 cycles before thread 1's fill of A to 3 after it.
                        The load must write back 5 cycles after thread 1's last fill of A or
                        B, every value must match the model, and every assertion must hold
                        to the end of the run. The run fails unless thread 0's fill falls
                        between the busy retry and the fill of A in some round
head_busy_other         Shared mode. Here A is the line the load misses on first, which
                        holds its first half in even rounds and its second in odd ones, and
                        the split point moves every two of the 8 rounds. A store of thread 0
                        to a line that is present but not writable waits in the CSB on its
                        ownership fill. The load then reads behind an ALU op, misses on A
                        and hits on B, and a notice takes B before the load is the head. The
                        ownership fill is placed 2 cycles after the fill of A, so the CSB's
                        retried write, whose mask covers the bank of B, falls in the cycle
                        of the load's retry after that fill. The retry must be answered hit
                        on A and busy on B, and the next one makes the load's first miss
                        request for B. A notice then takes A, and B is filled. The load must
                        make no miss request for A after the busy retry and must write back
                        with the model's value by 6 cycles after the fill of B, and every
                        assertion must hold to the end of the run. The run fails unless some
                        round meets the busy answer
head_strict_busy_other  Strict mode. Thread 0's load reads behind an ALU op, misses on A and
                        hits on B, and a notice with another hart's write takes B. The load
                        becomes the head, and its retry after the fill of A is answered busy
                        on B in the cycle of a younger load's fill, so it keeps A. A notice
                        then takes A, and the next retry misses on B. From the second round
                        thread 1 loads from B on a shared page, and its fill is placed from
                        its first slot after the keeping retry to 3 cycles after thread 0's
                        fill of B. The load must make no miss request for A after the keeping
                        retry and must write back with the model's value 5 cycles after
                        thread 0's first fill of B that no fill of thread 1 follows before
                        the retry, and every assertion must hold to the end of the run. The
                        run fails unless thread 1's fill falls before thread 0's fill of B in
                        some round and between that fill and its retry in another
head_busy_half          Shared mode, 8 rounds. Here A holds the first half and is present,
                        B is absent. The load reads behind an ALU op, hits on A and misses
                        on B, and a notice takes A. A CSB store's retried write, placed 2
                        cycles after the fill of B, makes the retry after that fill miss on
                        A and be answered busy on B. A notice of B is presented 0 to 6
                        cycles after the busy answer, and the fill of A is placed 6 to 40
                        cycles after it. The notice must be taken exactly in the cycle the
                        hold allows (after the next retry's P3, or after the restarted
                        hold's limit in the one round whose fill of A comes later), B must
                        not be asked for again except in that round, and the load must
                        write back with the model's value by 6 cycles after the last fill
head_strict_busy_half   Strict mode, 8 rounds, the same case with the busy answer on B from
                        the fill of a younger load of the thread in the retry's read cycle.
                        The fill of A comes 11 to 25 cycles after the busy answer in six
                        rounds, where the retry must hit on both lines, the notice of B must
                        wait for the hold and the load must write back exactly 5 cycles
                        after the fill of A. In two rounds it comes 39 and 47 cycles after,
                        where the notice may be taken after the limit, B may be asked for
                        once more, and the load must write back 5 cycles after the fill of B
======================  ====================================================================

Every run of the list passes on a top-level build without coverage of the
present RTL, and so do every ``snoop_head_*`` and ``review_head_*`` run,
``d6_fill_notice`` and ``d8_head_flush``. In ``head_busy_other`` all 8 rounds
reach the busy answer. In ``head_strict_busy_other`` all 10 rounds keep A
beside a busy B, and thread 1's fill of B falls before thread 0's in 7 rounds
and between thread 0's fill and its retry in 2, which take one more pass. Each
run of the list also fails on the RTL before the change that it was written
for:

* ``head_kept_flush`` 1, on the parent of commit 622d7e1, whose kept word's
  flush clear came after its write: rounds 0 to 2 pass. In round 3 the flush
  falls in the P3 cycle of the retry (cycle 116), and the load makes a miss
  request for A in cycle 126, five cycles after the fill of B.
* ``head_kept_flush`` 2, on the same RTL: rounds 0 to 3 pass. In round 4 the
  flush falls in the P3 cycle (175), and the load is not written back 5 cycles
  after the fill of B in cycle 180.
* ``head_strict_refill`` 1, on the parent of commit 34d2859, whose
  ``a_head_retry_bound`` excused no strict-mode fill of the other thread: the
  assertion fails at the end of cycle 49, in round 0, where thread 0's fill of
  B came in cycle 38 and thread 1's fill of A in cycle 43. With
  ``+verilator+noassert`` the run passes.
* ``head_busy_other`` 1, on commit a587675, whose ``a_head_retry_bound`` took
  any kept half as the other half kept: the assertion fails at the end of
  cycle 37, in round 0, at the miss request for B after the retry of cycle 31
  was answered hit on A and busy on B. With ``+verilator+noassert`` the run
  passes, every round reaches the case and the load writes back 4 cycles after
  the fill of B.
* ``head_strict_busy_other`` 1, on the same RTL: the assertion fails at the end
  of cycle 36, in round 0, at the miss request for B. With
  ``+verilator+noassert`` the run passes with the same counts as on the present
  RTL.
* ``head_busy_half`` 1, on commit c723289, whose hold ended with a retry whose
  first half missed and whose second half was busy: ``a_head_retry_bound``
  fails at the end of cycle 53, in round 0, at the second miss request for B.
  With ``+verilator+noassert`` the test's own check fails in round 0, because
  the notice of B presented in cycle 33 is taken in cycle 34 where cycle 54 is
  due. With the checks turned into notes, rounds 0 to 6 each also show the
  second miss on B and a writeback 13 to 17 cycles after the fill of A.
* ``head_strict_busy_half`` 1, on the same RTL: ``a_head_retry_bound`` fails at
  the end of cycle 46, in round 0. With ``+verilator+noassert`` the test fails
  in cycle 55, because the retry in cycle 44 hit on A and missed on B after the
  notice of B was taken in cycle 32.

``random`` 148 (strict profile, crossing loads, busy answers in 200 of 1,000
reads, absent lines, evictions and L2 notices) stands for random strict-mode
traffic of the same kind. On commit a587675 ``a_head_retry_bound`` stops it in
cycle 6,632 at a retry miss of a crossing head load on its other line after a
retry that kept the half on the line the load waited on, and on the present
RTL it passes. Of 1,172 random runs over ``random`` (shared and strict),
``strict_random``, ``split_values`` and ``snoop_random``, with and without
``+split_crossing`` and the busy knobs, the assertion stopped 3 on commit
a587675 and none on the present RTL. ``review_head_crossing`` with
``+knob_read_busy=300`` stopped on it in 46 of 300 seeds on commit a587675 and
in none on the present RTL. Its own writeback bound assumes a cache that never
answers busy, so most of those runs fail that check on either RTL, and they
are not part of the list.

Random traffic does not reach the busy second half beside a missing first
half. Of 1,450 random runs on each of commit c723289 and commit 99092c6 (the
restart on a busy second half, before the checks were narrowed), over
``random`` in both modes with crossing loads, busy answers, bank conflicts,
absent lines, evictions and L2 notices, ``strict_random``, ``split_values`` and
``review_head_crossing`` with busy answers, every run gave the same result on
both, and no head-load assertion fired. The first 20 seeds of each family on a
build with cover points hit no restart of the hold while the load waited, and
only about 0.6% of the random memory ops cross a line. The two directed tests
above stand for the case.

Planned cases
-------------

These need parts that are not built yet, or are not written yet:

* Store-set predictor clear by the register bit and by the clear interval at
  the top level. A predicted store flushed before it resolves is covered by
  ``storeset_flush``.
* Fairness at the write port: a thread with a ready write granted within two
  cycles while the other thread writes continuously.
