Formal proofs
=============

Three units carry ordering, ownership and bookkeeping rules that the random
tests reach only by chance: the allocation queue (``blsu_alloc_queue``), which
hands out LQ and SQ entries and computes the credits, the committed-store buffer
(``blsu_csb``), which drains committed stores to the cache write port, and the
miss table (``blsu_miss``), which merges misses by line. We check their rules
with SymbiYosys on a harness per unit. Each harness wraps the unchanged RTL, drives
every input freely within the unit's port rules, and keeps a small reference
model beside the unit. The properties compare the unit with that model.

CI runs the proofs with ``make formal``, after the tests and mutants. They are
read through ``read_slang``, which accepts clocked assertions of one expression
only, so every property is written as a single expression over the reference
model and registered flags (``p_`` names). Each is written again in temporal
form (``|->``, ``|=>``, ``s_`` names) for Verilator, and both forms run in a
random simulation of each harness.

For the allocation queue and the CSB, the reference model and both forms of the
properties live in one property module per unit, ``blsu_alloc_queue_sva`` and
``blsu_csb_sva``. The harness instantiates it beside the unit and adds the input
constraints, the supporting invariants of the induction and the cover
statements. These read the reference model inside the property module, and the
harness keeps no model of its own. The top-level testbench binds the same
module into the units (see Properties in the top-level testbench). The ``.sby``
scripts define ``FORMAL``, which leaves the temporal form out of the proof.

The CSB and miss table harnesses share one module of assumptions,
``blsu_formal_mode``, which starts the run in reset and lets the mode change
only after a cycle in which the unit was quiet. Each harness gives it its own
condition for quiet.

Allocation queue
----------------

The harness instantiates the queue with 8 entries and a reserve of 2 per thread,
which leaves a pool of 4. The reference model records which entries are held and
by which thread, from the lane takes and the releases.

The inputs are constrained as follows:

* A release names only entries that are held, so an entry is released once per
  allocation.
* A lone take uses the first candidate of its thread, and two takes use the
  first and second, as the allocation unit connects them.
* One take needs "can take one" and two takes need "can take two", both gated
  while a mode change is pending, as in the allocation unit.
* A mode change follows the register block: a write requests a mode, pending is
  the difference between requested and active mode, and the change takes effect
  only when no entry is held.

Properties:

===================  ===================================================================
Property             Rule
===================  ===================================================================
``p_take_free``      a lane that takes an entry gets one that is not held
``p_take_distinct``  no two lanes of one cycle, of either thread, get the same entry
``p_reserve_one``    a thread holding fewer entries than its reserve, in shared mode with
                     no change pending, never lacks "can take one" in two cycles in a row
``p_held_count``     the per-thread held count of the unit equals the held entries
``p_free_vector``    the free vector is the complement of the held entries
``p_owner_vector``   the owner of every held entry is the thread that took it
===================  ===================================================================

Induction needs two supporting invariants, which are proved as well: a thread
never holds more than its reserve plus the pool (``p_pool_bound``), and in
strict mode every held entry lies in its owner's half (``p_strict_halves``).

Note that the reserve property holds in the stronger form that the unit's own
assertion states. "Can take one" is missing for one cycle only, the first cycle
after a pending mode change has ended, because the credits are registered.

Committed-store buffer
----------------------

The buffer is proved at the full package size, 8 line entries per thread with
48-bit physical addresses, because the data and masks fall outside the cone of
the properties and the line addresses only decide merging. The reference model
numbers every new entry of a thread in transfer order (a 4-bit number per
entry, twice the ring size), counts the completed writes, and marks entries
that have been granted the port or have been written. The heads' ownership
sequence is the CSB's instance of ``blsu_ownership``, which the proof reads
with the CSB.

The inputs are free except for these rules:

* A transfer names a word inside its line and writes at least one byte.
* The mode changes only after a cycle in which both rings were empty and
  nothing was transferred, as the register block requires.

The cache answer, ownership grants, MSHR indices, fills, invalidations and the
strict-mode slot are free in every cycle. The atomics unit's write and window
inputs are tied off, so the proof covers the ring without atomics. The atomic
write's share of the port and the window's hold are checked by the assertions
in the CSB and by simulation only.

Properties:

======================  =================================================================
Property                Rule
======================  =================================================================
``p_drain_oldest``      a write grant sends the oldest unwritten entry of its thread, so
                        each thread's line writes leave in transfer order
``p_done_reported``     the write-done output matches the answer to the granted write
``p_write_wait``        in shared mode a thread whose write request was not granted is
                        granted in the next cycle, with the atomic ports tied off
``p_no_rewrite``        an entry whose write completed is never sent again
``p_no_late_merge``     no store merges into an entry after its first grant
``p_valid_matches``     the valid bits are exactly the entries not yet written
``p_ready_other_line``  the invalidation ready is high for a notice of any line other
                        than the two heads' lines
======================  =================================================================

The bounded wait is stated on the unit's write request (entry present and head
ready). A head waiting for ownership does not request, so the time to refill
the line is not covered.

Induction needs the ring shape (tail is head plus count, live entries are
contiguous from the head), the numbering of the live entries from the head, and
the head state that goes with an outstanding answer. These are proved along
with the properties.

Miss table
----------

The miss table is checked at the full package size, 16 MSHRs and three
requesters (both load pipes and the CSB's ownership port). Request lines are
limited to four values, so requests meet on a line in most cycles. The
reference model marks an entry held from its allocation to its fill and sent
from the cycle its miss request is taken, and keeps every grant with its line
for one cycle.

The inputs are free except for these rules:

* The L2 fills only an entry whose miss request it has taken, or a free entry,
  as a fill left over from before a reset.
* The mode changes only after a cycle with an empty table and no request. The
  register block waits for both threads to be quiet, and the MSHR counts are
  part of quiet.
* A line claim of either thread stands only in strict mode. Its line, its
  length and its paused cycles are free otherwise.

Properties:

========================  ==============================================================
Property                  Rule
========================  ==============================================================
``p_one_entry_per_line``  no two held entries have the same line (of the same thread, in
                          strict mode), so a line is never requested twice
``p_grant_holds_line``    a granted request, joined or allocated, names an entry that
                          holds its line in the next cycle unless that entry was filled
                          in the grant cycle, so the fill that wakes it is never lost
``p_send_once``           a miss request leaves only for a held entry whose request has
                          not left before
``p_valid_matches``       the valid bits are exactly the held entries
``p_pending_matches``     the pending bits are exactly the held entries not yet sent
``p_claim_kept_back``     no miss request is presented for a line that the other thread
                          claims
========================  ==============================================================

Neither k-induction with smtbmc (no answer in 5 minutes at step 2) nor abc pdr
(no progress in its first minutes) closed this proof, so the table is checked
by bounded model checking with abc bmc3 to a depth of 8 cycles from reset. The
cover run reaches three allocations in one cycle (step 2), one line held by both
threads in strict mode (step 3) and a join on an entry whose request has left
(step 4), and a pending entry of the slot owner kept back by a claim (step 3).
The bound of a claim comes from the atomics unit, so the harness leaves it free
and the unit's assertion ``a_claim_hold_bound`` checks it in simulation. The
assertion counts only the cycles in which the holding claim is not paused
(``claim_paused_i``). Three allocations a cycle can fill the 16 entries within 6 cycles,
but a cover of the full table did not finish within 2 minutes at step 8, so it
is not part of the run.

The temporal forms are in ``blsu_miss_sva``, and a random run of 6,000 cycles
with mode changes, quota writes, miss-port backpressure and strict-mode claims
of at most 32 counted cycles, paused in about one cycle in four, checks both
forms under Verilator. They are not bound into the top-level testbench. There the
unit's own assertions state the nearest rules: ``a_one_entry_per_line``,
``a_miss_pending`` and ``a_grant_names_entry`` (which checks that the entry is
held or allocated, but not its line).

Results
-------

The allocation queue and CSB proofs close by k-induction with the smtbmc engine
and Yices. The abc pdr engine did not close the allocation proof within 10
minutes, so it is not used there.
Run times are wall-clock times of the prove or bmc task. The quiet column was
measured before the properties moved into one module per unit, with the same
assertions and assumptions, and its miss table figure at a load average of
about 7. The loaded column is of the present files, on the shared machine at a
load average of about 23 on 8 cores.

==================  ========================  =========  ===============  ============  ==============
Proof               Size                      Engine     Result           Quiet         Loaded
==================  ========================  =========  ===============  ============  ==============
allocation queue    8 entries, reserve 2      smtbmc     proved, k = 4    33 s          126 s
CSB                 full size                 smtbmc     proved, k = 6    10 s          21 s
miss table          full size, 4 lines        abc bmc3   depth 8 passed   34 s          70 s
==================  ========================  =========  ===============  ============  ==============

At the same load the whole of ``make formal`` took 500 seconds from an empty
build folder. The six SymbiYosys tasks took 237 seconds of it (the cover runs 1
to 12 seconds each), and the Verilator builds of the three harness simulations
most of the rest. With the simulations already built, it took 1.9 minutes at a
load average of about 7.
Each SymbiYosys task is stopped after 600 s (``PROOF_TIMEOUT``), and a task
stopped this way fails ``make formal``, so a heavily loaded CI machine can fail
the proofs without a fault in the RTL. We have seen this once, at a load average
of about 45 with the memory nearly full: the induction of the allocation proof
was stopped at 600 s, and the same files proved in 43 s later at a load average
of about 40.

Every cover statement of the allocation and CSB harnesses is reached within
10 cycles (both threads taking two entries, a full queue, a take in strict
mode, a full ring, a retried write completing, a merge after a write and a
one-cycle wait at the write port), so the constraints leave the interesting
states reachable.

The random runs use a fixed seed. The allocation run has 5,000 cycles with
phases of low and high release rates and phases in which one thread takes the
whole pool. The CSB run has 6,000 cycles with four mode changes, refused writes
and retries. Both runs keep the units' own assertions enabled.

Properties in the top-level testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harnesses check the units against free inputs at small sizes. To check the
same rules with the real neighbours and at the chip sizes, the testbench binds
the property modules of the proofs into the units: ``blsu_alloc_queue_sva`` into
every allocation queue (LQ 64 entries with reserve 16, SQ 48 with reserve 12)
and ``blsu_csb_sva`` into the CSB. The bind statements are in the testbench, and
the top-level build compiles them with the property modules, so every top-level
run checks both forms of every property with assertions on. The mutant builds
compile them as well.

The CSB module takes the grant of the ring and the done of an atomic write as
inputs, because the atomics unit shares the write port at the top level:

* The testbench connects the unit's ring grant (``write_grant``) and its
  atomic done. The reference model then counts only grants of the rings, and
  ``p_done_reported`` allows the done of an atomic write beside the ring's.
* The harness connects the grant of the write port and ties the atomic done
  low. With the atomic ports tied off the two connections carry the same
  values.
* ``p_write_wait`` is kept as proved, with atomic writes present. A thread
  whose request loses to an atomic write must win in the next cycle, which is
  the rule that the unit's own ``a_write_wait_bound`` states.

====================  ==================================
Property              Also stated by the unit
====================  ==================================
``p_take_free``       ``ExclusiveAllocation``
``p_take_distinct``   ``DistinctAllocation``
``p_reserve_one``     ``ReserveOne``
``p_held_count``      ``HeldCountMatches``
``p_free_vector``
``p_owner_vector``
``p_drain_oldest``    ``a_drain_order``
``p_done_reported``
``p_write_wait``      ``a_write_wait_bound``
``p_no_rewrite``      ``a_stores_conserved``
``p_no_late_merge``
``p_valid_matches``   ``a_ring_count``
====================  ==================================

Each property runs in the testbench in both forms, ``s_take_free`` beside
``p_take_free`` and so on. The supporting invariants of the induction (ring
shape, numbering, pool bound, strict halves) serve the induction only and stay
in the harnesses. So does ``p_ready_other_line``, which the top-level testbench
does not check.

To show that the bound checks fire at the top level, a scratch copy of the RTL
outside the repository was given one fault per unit and built into the
top-level testbench. Each fault was run with the stimulus of one run of the
list:

==========================================  =================  ================================================
Fault in the copy                           Stimulus           Result
==========================================  =================  ================================================
releases not subtracted from the held       ``random`` 2       ``p_held_count`` and ``s_held_count`` fail in the
count                                                          LQ's queue at cycle 45, together with the unit's
                                                               ``HeldCountMatches``
granted entry not sealed against merging    ``csb_order`` 1    ``p_no_late_merge`` and ``s_no_late_merge`` fail
                                                               at cycle 19, one cycle before the unit's
                                                               ``a_stores_conserved`` and before the test's own
                                                               check of the line write
==========================================  =================  ================================================

The same runs pass on the repository's RTL.

Broken lines
~~~~~~~~~~~~

To show that each property can fail, ``make -C formal mutants`` copies the RTL
into the build directory, changes one line in the copy, and runs a bounded check
(depth 16) with only the property under test. Every change below is caught by
its property, and the random run of the same copy fires both forms of the
property in every case. The ten changes took 213 seconds on the shared
machine.

==============================================  ======================  ==========
Change in the copy                              Property that fails     Step
==============================================  ======================  ==========
taken entries stay in the free vector           ``p_take_free``         3
pool of one entry offered to both threads       ``p_take_distinct``     4
"can take one" needs two entries available      ``p_reserve_one``       5
reserve owed computed one short                 ``p_reserve_one``       6
releases not subtracted from the held count     ``p_held_count``        4
entry freed on a refused write                  ``p_drain_oldest``      6
a lone request of the last writer not granted   ``p_write_wait``        4
head not advanced after a completed write       ``p_no_rewrite``        5
granted entry not sealed against merging        ``p_no_late_merge``     4
ownership hold keeps back a notice of any line  ``p_ready_other_line``  5
==============================================  ======================  ==========

Two of the changes were also run through the full prove task, in a scratch copy
of the RTL and the proofs. With the granted entry left unsealed, the base case
of the CSB proof fails the supporting invariant ``p_sealed_granted`` at step 4.
With releases left out of the held count, the allocation proof's base case
passes to its depth of 4 and the induction fails on ``p_held_count``, so the
task ends undecided, which fails ``make formal`` as well.

What is not proved
------------------

* Anything in the miss table beyond 8 cycles from reset, the oldest-first order
  of its miss requests, its quotas and the progress of a pending request.

* The allocation queue at the chip sizes (LQ 64 entries with reserve 16, SQ 48
  with reserve 12). The proof covers the logic at 8 entries only.
* Generation bits of the allocation tags, and the 32-cycle hold of killed
  entries, which lives in the LQ and SQ entries.
* Merged write data and masks (the write carries the union of its stores), and
  the forwarding search of the CSB.
* Progress of a refused write: the ownership request, the fill and the retry
  depend on the miss table. That the invalidation hold keeps the head's line
  until the retry is not proved, only that it keeps no other line.
* The strict-mode slot rule of the write and ownership ports.
* Anything across units. The harnesses assume the port rules that the
  allocation unit, the SQ and the register block keep, without proving them.

The harnesses read internal signals of the units (held count, free and owner
vectors, ring pointers, valid and sealed bits, head state, write request, merge
and target), and so do the testbench's bind statements, so a rename in either
unit needs the same rename in its harness and its bind statement.
