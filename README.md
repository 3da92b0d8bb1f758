# bubup-LSU

A two-thread out-of-order load-store unit for a 64-bit RISC-V server core, in
SystemVerilog, for the ASAP7 flow at 400 MHz. Both threads keep a guaranteed
share of every queue, and a strict partition mode makes one thread's timing
independent of the other's.

```
            dispatch (2 lanes/thread)   late operands (2)     commit, flush, ROB head
                     |                       |                        |
                     v                       v                        v
  +----------+   +---------+   +----------------------+   +-----------------------+
  | blsu_csr |   | alloc   |-->| LQ (64)   SQ (48)    |<--| commit / flush by ROB |
  | regs,    |   | credits |   | wait states, masks,  |   +-----------------------+
  | counters |   +---------+   | violation search,    |--> replay requests (per thread)
  +----------+        |        | snoop marks          |<-- invalidations, evictions
  | storeset |<-------+        +----------------------+
  | SSIT,    |---------------->  |      |        ^  ^
  | LFST     |  predicted store  |      |        |  | forwarding search
  +----------+           ready   v      v ready  |  |
                         +--------------------+  |  |
                         | issue: age matrices|  |  |
                         | pickers, cap, slots|  |  |
                         +--------------------+  |  |
                           |        |        |   |  |
                           v        v        v   |  |
                    load pipe 0  load pipe 1  store-address pipe
                    P0..P3       P0..P3       S0..S3 (S3: violation search)
                      |  |         |  |          |
                TLB <-+  +-> cache read ports    +--> TLB
                      |            |
                      v            v
                 writeback 0   writeback 1          store completion (per thread)

   SQ --committed stores--> CSB (8 lines/thread) --line writes--> cache write port
   load pipes, CSB --misses--> miss table (16 MSHRs) --miss requests--> L2; fill done
```

## What works today

- Dispatch of two ops per thread per cycle with registered per-thread,
  per-queue credits, reserves of 16 LQ and 12 SQ entries per thread, a shared
  pool with borrow and return, and a strict split mode.
- Allocation tags with a generation bit, stale late operands dropped and
  counted, and killed entries held out of allocation for the 32-cycle operand
  drain limit.
- Age-ordered picks over both threads on two load pipes (the second on another
  bank) and one store-address pipe from registered ready bits, the per-thread
  replay cap with the oldest load exempt, the shared-mode fair share with a
  guaranteed minimum pick rate for a thread on misses, and the strict-mode
  slots.
- Loads that issue past older stores with unresolved addresses. The violation
  search at the store's S3 names the oldest violating load of the thread on
  the replay-request port in the next cycle and trains the store-set
  predictor (thread-tagged SSIT, per-thread LFST read at dispatch in program
  order, strict-mode halves).
- Snoop replay. Invalidation and eviction notices and the other thread's
  writes cancel loads in flight on the line and replay written-back
  uncommitted loads through the ROB, with the ROB head exempt. A head load
  that waits on a fill holds notices of its line from the fill until its
  retry, for at most 32 cycles, and a crossing head load keeps the half that
  has its value while the other half waits. The RVWMO
  checker of the reference model judges every single-LSU and two-LSU run.
- Load pipes with a four-cycle load-to-use on a hit and on a full forward
  (five in strict mode), also for a load whose PC hits the SSIT when its
  predicted store has resolved its address,
  byte-masked forwarding from the youngest older store of the same thread (SQ,
  then the thread's CSB), partial-overlap and missing-data waits, and precise
  page and access faults.
- Split accesses. A load that crosses an 8-byte boundary takes both load pipes
  in one pick and writes back once, and a crossing store resolves its halves in
  two store-address passes and drains through the CSB, in one line write when
  both halves fall in one line. A fault on the second half reports the next
  word's address, and a first half that misses in the TLB is translated before
  a second half's fault is reported.
- Store completion no earlier than the cycle after the store's S3, FENCE at the
  ROB head with the W-before-R drain rule, FENCE.TSO.
- AMO, LR and SC in word and double size at the ROB head after the thread's
  stores have drained, with a need-writable read, an ALU stage of its own, the
  read-write window that holds invalidations and the other thread's writes to
  the line, ownership retry with the hold after the fill, one reservation per
  thread (kept across every flush, cleared by the thread's SC, a notice, the
  other thread's write and a mode switch), a bounded hold of notices on an
  LR's line for LR/SC progress, and atomic-busy up to the commit. In shared
  mode one atomic access runs at a time for both threads. In strict mode each
  thread has its own sequencer on an eight-slot frame, so one thread's atomics
  keep their cycles whatever the other thread runs, and an atomic claims its
  line for up to 32 cycles, during which the other thread's misses for that
  line wait, so two threads on one line no longer livelock. Misaligned atomics
  raise address-misaligned without a cache access.
- The CSB with 8 line entries per thread, coalescing, in-order drain per
  thread, alternating write-port arbitration, write misses with ownership
  retry and the invalidation hold after the fill, through the same
  ownership-sequence module as the atomics unit.
- The miss table with same-line merging across both pipes and the CSB,
  per-thread quotas, oldest-first miss requests and fill wake-ups.
- Strict mode in which every TLB request, cache read, cache write and miss
  request of a cycle belongs to that cycle's owner, given on ``slot_o`` to the
  cache. The CSB's, the head load's and the atomics unit's holds of the
  invalidation port keep back only notices of their own lines, and the cache's strict-mode rules (own
  ways, lines dropped at the switch, notices in the owner's slots) are stated
  in the interface and kept by the testbench's cache.
- Registers, per-thread counters, mode switch with the pending stall, status.

## Known issues

Failing runs, features not yet built and missed targets stand in one list,
`dv/tests/known_issues.txt`, a line and a reason each. The test runner reads
its runs, so a listed run does not fail `make test`. In short:

- Head-load progress is bounded only in strict mode, from the head's last fill
  that the other thread does not follow with a fill of the same line, and
  only with a cache that does not answer its retries busy without end. The
  shared-mode bound is not built (D-3, D-5).
- Fair share: a memset store stream or a strided miss stream beside a
  one-bank partner with a cache that makes fill-cycle reads busy keeps the
  partner at about 0.875 by the rules (F-2), a re-miss with two lines in
  flight counts twice (F-5), and a 17-cycle atomic loop can lock onto the
  owed pick (F-6). Two fixes have no run that reaches their case (F-1, F-3).
- Timing is not met on the last timed RTL and the present RTL has not been
  timed at full size (see Timing).
- Place and route has no routed figures yet, paths between units are checked
  only against port budgets, and the top-level test on the netlist has no
  result (see Place and route).
- On two cores the CI run takes 71 minutes, inside its 120-minute limit but
  more than twice its half-hour aim (see Running).

## Measured results

Measured by `make test`, targets from the requirements:

| Figure | Test | Result | Target |
| --- | --- | --- | --- |
| Load-to-use, cache hit | `latency` | 4 cycles | 4 cycles |
| Load-to-use, full forward | `latency` | 4 cycles | 4 cycles |
| Load-to-use in strict mode, both threads | `strict_load_to_use` | 5 cycles | none stated |
| Load-to-use of a load whose PC hits the SSIT, no store named and the named store resolved | `latency` run 2, `ssit_load_to_use` (`make test`) | 4 cycles | 4 cycles |
| Loads per cycle, 2:1 all-hit stream of both threads, 20,000 cycles | `throughput` | 2.00 | at least 1.8 |
| Stores per cycle, same stream | `throughput` | 1.00 | at least 0.9 |
| One thread's 2:1 all-hit rate beside the other streaming sequential or strided misses, relative to alone, fill latency 1 and 80, both thread roles, ROB commit delay 0, 2, 8 and 16 | `fairness` (`make test`) | 0.997 to 1.006 | at least 0.9 |
| The same with the measured thread on loads only (2.0 loads per cycle alone), beside sequential, strided, byte and halfword miss streams | `fairness` (`make test`) | 0.969 to 0.974 | at least 0.9 |
| The same with both threads' loads on one bank (1.0 per cycle alone) | `fairness` (`make test`) | 0.937 to 0.938 | at least 0.9 |
| Picks of the thread on misses per 16 cycles with an eligible load, loads-only streams | `fairness` (`make test`) | 1.000 to 1.032 | at least 1 (the specification's minimum) |
| A loads-only partner whose loads all fall on the bank of the other thread's ownership-miss AMOs, fill latency 1 and 80 | `fair_atomics_bank` (`make test`) | 0.943, 0.981 | at least 0.9 |
| A one-bank loads-only partner beside sequential doubleword misses, with a cache that answers busy for every write and strict-mode fill on a read's bank (shared-mode fills never make a read busy), fill latency 1 and 80 | `fair_fill_busy` (`make test`) | 0.970, 0.978 | at least 0.9 |
| A loads-only all-hit partner beside a memset (fill latency 1 and 80) and beside stores that hit at stride 64, with a cache that answers busy for every write it may refuse on a read's bank (in shared mode only the writing thread's reads) | `fair_store_memset`, `fair_store_hits` (`make test`) | 1.000, 1.000, 1.000 | at least 0.9 |
| A one-bank loads-only partner beside an LR spin loop on its bank | `fair_lr_spin` (`make test`) | 0.945 | at least 0.9 |
| AMOs of a thread whose bank has the other thread's ready loads, beside that thread's own AMO stream, 3,000 cycles | `fair_atomics_both` (`make test`) | 187 | at least 23 |
| A partner loading doublewords in address order with one absent line in 16, fill latency 1 and 80, never on misses | `fair_seq_partner` (`make test`) | 0.985, 0.976 | at least 0.9 |
| A partner idle for 16 cycles every 400 loads beside misses at fill latency 100 | `fair_lq_gaps` (`make test`) | 0.984 | at least 0.9 |
| Most LQ entries of the thread on misses beside an idle partner and beside a loads-only partner | `fair_lq_share` (`make test`) | 32 | at most 32 |
| Picks of the thread on misses per 16 cycles with an eligible load, in the `fair_` runs other than the atomics runs | `fair_split`, `fair_rare_misses`, `fair_seq_partner`, `fair_lq_share`, `fair_lq_gaps`, `fair_fill_busy` (`make test`) | 1.000 to 8.767 | at least 1 |
| Load-to-use of a split load, both halves hitting, across a word, a line and a page | `split_latency` | 4 cycles | 4 cycles |
| The same with either half missing, fill latency 10, against an aligned miss (19 cycles) | `split_latency` | 19 cycles | no worse than one miss |
| Flush-to-quiet after an interrupt, over every cycle of a window of a compiled program, thread 0 (run 1) and thread 1 (run 2) | `iss_sweep` | max 34, median 34 cycles for each thread | none stated |
| RTL line and branch coverage (Verilator points), top-level runs of `make test` | `make coverage` | 99.7% lines, 99.7% branches | at least 90% each |
| Thread 1's completion trace in strict mode, differences with and without thread 0's traffic of four kinds (five with atomics in run 2), with a cache whose reads and writes of one bank delay each other | `strict_trace` | 0 | 0 |
| The measured thread's completion trace in strict mode, both threads running AMOs and LR/SC on their own lines with notices to each thread's lines, with and without the other thread's traffic, thread 1 (runs 1 and 3) and thread 0 (run 2) measured | `strict_trace_atomics` (`make test`) | 0 | 0 |

The solo rates that the fairness ratios divide by are 1.50 to 1.51 per cycle
for the 2:1 stream and 2.00 for loads only (`fairness`, printed as
`fairness_solo_rate`). Runs 6 and 7 of `fairness` commit 8 and 16 cycles after
writeback, and the `fair_atomics`, `fair_split`, `fair_rare_misses` and
`fair_lq_share` runs keep a loads-only stream at 0.969 to 0.997 of its solo
rate beside ownership-miss AMOs, crossing-load misses, misses of its own once
in 256 loads and a thread on misses that first ran alone (`make test`).

The litmus suite (`make test`, two-LSU runs `mp_litmus`) runs 32 tests, plain,
fenced, with FENCE.TSO and with AMOs and LR/SC, 200 iterations each, across
both LSUs and within one, and seven of them again under a profile of frequent
evictions and invalidations. The RVWMO checker judges every two-LSU run. Each
run prints the allowed outcomes it saw and those it never saw.

The mutant campaign (`make mutants`) applies the 31 deliberate one-line faults
of `dv/mutants/mutants.tsv` to a schemata copy of the RTL and runs each against
its named test. Four rows have left the table because their lines are gone:
one when the fair share was rewritten, row 33 when the reservation clears were
rewritten, and rows 32 and 34 when the atomics unit took one sequencer per
thread. Row 35, in the atomics unit, survives and is waived as equivalent, with
its reason in the table.

`make model` runs both Murphi models with Rumur to completion with no error
found: the protocol model explores 599,936 states with 1,790,056 rules fired in
39 s and the pipeline model 231,895 states with 1,382,291 rules fired in 159 s,
and the whole target takes 255 s with the builds of both verifiers, on the
shared machine. `make formal` proves
allocation exclusivity and the reserve guarantee (allocation queue at 8
entries) and per-thread drain order and the write-port wait (CSB at full size)
by k-induction, with the atomics unit's ports of the CSB tied off, and checks
the miss table's single entry per line and single miss request per entry to a
depth of 8 cycles. The property modules of the allocation queue and CSB
proofs are bound into the top-level testbench as well. `make formal` is part of
CI, `make model` is not. Both pass on the present sources.

## Timing

The full-size block is synthesized with `make synth` (OpenROAD flow scripts,
ASAP7, slow corner, ideal clocks, before placement), outside CI, and `make
timing` reports its setup timing with OpenSTA on the synthesized netlist.
Timing is not met.

| Run | Cell area | Worst slack at 2,500 ps | Total negative slack |
| --- | --- | --- | --- |
| First RTL | 69,573 um2 | -818 ps | -353,886 ps |
| RTL before loads passed stores | 69,870 um2 | -431 ps | -148,164 ps |
| RTL with loads passing stores and the store-set predictor | 86,972 um2 | -947 ps | -343,828 ps |
| The same with snoop replay, the strict-mode hold stage and the registered store-set prediction | 95,092 um2 | -409 ps | -29,849 ps |
| The same with atomics, split accesses, the allocation unit's copy of the release vector and the miss table's fill flag (fifth run) | 108,038 um2 | -270 ps | -59,507 ps |
| The same with the strict-mode, atomics, split-store and fair-share changes after the fifth run (sixth run) | 107,172 um2 | -305.5 ps | -43,005.5 ps |
| The same with the split SQ search, the SSIT-hit pick and the PC folds, without the head-load hold and the last atomics and fair-share changes (seventh run) | 101,362 um2 | -562.0 ps | -318,087.4 ps |

The issue unit alone after the fair-share changes (`make synth-unit
UNIT=blsu_issue`) had -342.5 ps of worst slack (TNS -1,128.7 ps) on seven
port-to-port paths from the strict-mode bit of `config_i` to `load_pick_o`,
with 500 ps of outside logic on each side. The pickers now take the mode from a
register of the issue unit. A `make synth-unit UNIT=blsu_issue` of that RTL,
before the head-load mask and the debt count, had not finished after two
hours on the shared machine, so the unit's present figure is not known. No figure of the unit before those
changes comes from the same target. In the sixth run the worst path through
the issue unit's load pick, from the CSR's strict-mode register into the LQ
entries' ready flops, had -10.6 ps (OpenSTA on the netlist of `make synth`,
asked for the paths through the pick outputs, known issue `issue-unit-timing`).

The seventh run is worse than the sixth. Its ten worst paths run from the TLB
answer of the store-address pipe (`tlb_resp_i`, S2) through each SQ entry's
next-cycle address into the P2 compare's match flops (`covers_q`) of both
forwarding searches. The compare takes a store address written in the same
cycle, so the S2 address drives all 48 entries' compare inputs, and one gate of
the store-address pipe takes 1,375 ps on that net. The present RTL compares in P2
against the registered entry addresses only, with one separate compare of each
load against the store-address pipe's S2 address, and gives each SQ entry its
own gated copy of the S2 write. It has not been timed at full size.

The seventh run's failing endpoints, from OpenSTA on its netlist with every
failing endpoint reported (4,837 endpoints):

| Endpoints of the seventh run | Count | Worst slack | Path |
| --- | --- | --- | --- |
| P2 match flops of both forwarding searches (`covers_q`, `overlap_q`, `on_high_q`) | 288 | -562.0 ps | from the store-address pipe's TLB answer through each entry's next-cycle address |
| SQ entries' address, mask, `tlb_wait`, `cause` and `fault_high` flops | 4,489 | -251.9 ps | from the same TLB answer, through the gate of the store-address pipe that drives every entry |
| CSR's strict-mode, slot and status flops | 3 | -149.4 ps | from the SQ's release vector (one inverter driving 266 loads, 1,103 ps) through the SQ counts |
| `replay_o` | 17 | -143.2 ps | from `commit_tag_i` through the LQ's replay select, input to output |
| CSB entries' mask flops | 40 | -16.4 ps | from an SQ entry's thread flop through its fanout buffers, the transfer pick and the transfer read into the CSB's merge |

The present RTL registers the SQ counts from the entries held in the next
cycle, which takes the release vector off the third path.

The worst paths of the fifth and sixth runs run from load pipe 0's P3
physical address through the SQ's forwarding search (address compare and
youngest-older select) into the LQ entries' ready flops (-270 to -238 ps in the
fifth run, and the ten worst paths of the sixth, from -305.5 ps). The credit
paths of the fourth run no longer fail. The sixth run is of the RTL before the
split SQ search, the SSIT-hit pick, the head-load hold and the last atomics and
fair-share changes, which have not been timed at full size.

The worst path of the second run, from the SQ's address-resolved vector
through the LQ's older-store check and both load picks into the LQ's in-flight
marking, is gone: the ready bits that the pickers read come from flops, a pick
sets a registered mark, and the store-set check reads a registered SQ vector.
The third run's worst paths ran from the SQ's registered release vector
through the LFST's release check and the prediction into the LQ entry's
store-set wait (-603 ps) and the LQ's event counts (-947 ps). The fourth run
registers the prediction in the LQ before its entries take it and counts the
waits from a registered flag, and those paths no longer fail. It cost one
cycle of load-to-use for a load whose PC hits the SSIT, which the present RTL
gives back (see below).

The fourth run's failing endpoints, from OpenSTA on its netlist with every
failing endpoint reported:

| Endpoints of the fourth run | Worst slack | Path |
| --- | --- | --- |
| SQ allocation queue's `favor_q` flop, credits and held counts | -409 to -16 ps | from the SQ's release vector through the allocation count |
| LQ entries' ready flops | -259 ps | from the CSR's strict-mode register through the CSB's ownership pick, the miss table's answer, the CSB's invalidation ready and load pipe 0's snoop cancel |
| STA pipe's S1 valid flop | -152 ps | from the strict-mode register through the issue unit's store-address pick and the SQ read |
| LQ entries' state flops | -134 ps | as the ready flops |
| `load_wb_valid_o` | -123 ps | as the ready flops, to the port |
| `replay_o` | -112 ps | from `commit_tag_i` through the LQ's replay select, input to output |
| issue unit's replay-cap flops | -86 to -9 ps | as the ready flops |
| load pipe 1's P1 op flops | -47 ps | from the strict-mode register through the issue unit's load pick and the LQ read |
| CSR's strict-mode register | -1 ps | from the SQ's release vector through the SQ's counts and the quiet check |

In the third run's netlist every bit of the SQ's release vector drives 254
loads through one small inverter, which alone takes about 1,180 ps. In the
fourth run's it drives 253 loads and takes about 1,040 ps. The strict-mode
input of the issue unit is buffered as a chain of 16 buffers of fanout 10,
about 800 ps. The hierarchical synthesis leaves such nets as they are, and the
full-size block has not been placed, so the repair of long nets after
placement has not been run on it.

Two changes after the fourth run act on these paths, with no change of
latency:

- The allocation unit registers its own copy of the SQ's release vector from
  the SQ's next-cycle vector, so the credits no longer wait for the release
  net.
- The miss table flags a request that joins the entry filled in the same
  cycle, from a compare with the filled entry's line. The CSB and the atomics
  unit start their ownership hold from that flag instead of comparing the
  answer's index with the fill, which takes the same-cycle merge and the
  allocation order off the path into the invalidation port's ready.

The fifth run above includes these two changes. A `make synth` of the full
block takes about three hours on the shared build machine.

Three changes after the fifth run act on its worst path:

- The SQ compares the load's address with every entry in P2 (in strict mode
  the hold stage), against the address each entry will hold in P3, and
  registers the matches. P3 starts the youngest-older select from those flops,
  so the 48-entry address compare is off the path into the LQ.
- The SQ reports whether its forwarding source's data arrives or the source is
  freed in the P3 cycle, from its one-hot select, and the LQ's same-cycle wake
  at the result no longer decodes the SQ index.
- A load whose PC hits the SSIT is no longer held for its prediction. P2 reads
  the entry's store-set wait flop, which gates only the writeback and the
  outcome in P3.

The LQ and SQ entries also keep the 8-bit fold of the op's PC instead of the
PC, about 6,700 flops fewer at full size.

No full-size run of the present RTL has finished. Each changed unit was
synthesized alone with the block's settings and constraints (ports at 500 ps in
and out, slow corner), on the RTL before these changes and on the present RTL.
The figures are from `make synth-unit UNIT=blsu_load_pipe` and `make
synth-unit UNIT=blsu_storeset`. The LQ's figure before is from the same flow
configuration and constraints run by hand before that target existed (it gives
the target's figures for the other two units), and its worst path runs from
`commit_tag_i` through the replay select to `replay_o`, the input-to-output
path of the fourth run, which these changes do not touch. The SQ runs and the
LQ run of the present RTL had not finished when these notes were written.

| Unit | Worst slack before | Worst slack now | Flops before | Flops now |
| --- | --- | --- | --- | --- |
| `blsu_load_pipe` | 1,015.8 ps | 1,052.0 ps | 701 | 703 |
| `blsu_storeset` | 823.7 ps | 868.1 ps | 4,233 | 4,123 |
| `blsu_sq` | not finished | not finished | | |
| `blsu_lq` | -42.8 ps (TNS -551.5 ps) | -119.7 ps (TNS -951.3 ps) | | 19,534 |

A unit alone sees every port at 20 percent of the cycle, so these figures do
not show the cross-unit path from the load pipe through the SQ into the LQ.
In the load pipe the path from the SQ's answer to the LQ result port takes
372 ps now (384 ps before), and in the LQ before these changes the path from
the result port into the entries' ready flops took 990 ps, both measured with
OpenSTA on the unit netlists.

The kept word of a crossing head load adds 160 flops to pipe 0's load pipe.
`make synth-unit UNIT=blsu_load_pipe` then gives 953.0 ps worst slack (TNS 0),
863 flops and 855.6 um2, against 1,052.0 ps, 703 flops and 677.0 um2 before.
The worst path runs from the SQ's answer through the source select and the
16-byte shift to `load_wb_o`. The path from the SQ's hit to the LQ result port
now takes 412.5 ps, against 371.7 ps on the netlist before, so the path into
the LQ's ready flops is about 41 ps longer. The LQ's part of the change (the
bound assertion and its flops) is outside synthesis and adds only an input port
that the assertion reads. `make synth-unit UNIT=blsu_lq` on this RTL gives
-119.7 ps (TNS -951.3 ps) and 36,550 um2, with its worst path from
`commit_tag_i` through the replay select to `replay_o`, the path of the figure
before.

## Place and route

`make pnr` lays the block out unit by unit with the OpenROAD flow scripts for
ASAP7, one run per unit instance (twelve runs, the two load pipes apart), from
`syn/pnr.mk` and the same `syn/constraint.sdc` as synthesis. The runs use
reduced sizes (LQ 8, SQ 5, CSB 2 lines per thread, 4 MSHRs, SSIT 16, 8 store
sets), selected by the define `BLSU_REDUCED`, at which every unit has fewer
than 40,000 cells after synthesis. `make pnr-report` fails unless every run is
under that size, every net is routed, the router ends with no violation and
setup and hold slack are not negative at the WC and BC corners with propagated
clocks. Paths that cross units are checked only against the port budgets of
the SDC, whose port delays count from the clock's arrival at one of the unit's
own registers.

The whole reduced block has 129,292 cells after synthesis (`make gls-synth`),
and the largest runs are the SQ (34,851 cells), the LQ (32,971) and the CSB
(24,671), as synthesized by `make pnr`. Seven runs are routed and clean by
`make pnr-report`: the issue unit (4,180 cells, 250.9 ps of setup slack at
WC), the CSR, the store-set predictor, both load pipes, the store-address pipe
and the allocation unit, each with no unrouted net, no router violation and
positive setup and hold slack at WC and BC. The LQ, SQ and CSB runs stopped
before routing, and the atomics unit and miss table runs were still in
detailed routing when these notes were written (see `doc/pnr.rst`).

`make gls-synth` synthesizes the whole reduced block for the gate-level checks
(131,099 cells at commit 0ef4a60). `make gls-test` passes `csb_order` on that
netlist under Verilator with the reference model's checks, and `make gls-fault`
shows that the same run fails when one gate of the CSB's line write data is
inverted. `make gls-reset` fails on it, because Icarus cannot resolve load pipe
1's valid outputs through logic that synthesis merged with unreset payload
flops, and `make gls-reset-sat` proves that pipe's TLB request low in reset.
`doc/pnr.rst` gives the sizes, the split, the constraints and every run's
figures.

## Documents

- `doc/interface.rst`: ports, handshakes, registers, reset, timing, and the
  outcome wherever requests meet.
- `doc/design.rst`: the microarchitecture.
- `doc/design_review.rst`: review findings and the test or run covering each.
- `doc/verification.rst`: the testbench, reference model and test plan.
- `doc/iss_replay.rst`: program replay traces.
- `doc/model.rst`: the Murphi models of the ordering protocol and pipeline.
- `doc/formal.rst`: the formal proofs.
- `doc/pnr.rst`: place and route at reduced sizes, and the gate-level checks.
- `sw/blsu_regs.h`: the register header for software.

## Running

Tools: Verilator 5.052 with `verilator_coverage`, slang, Yosys with
`read_slang`, SymbiYosys with Yices, Python 3, and the Debian packages
`gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf` and `qemu-user`.
`.ci/run` installs the Debian packages.

The test command, which CI runs:

```
make lint elab test mutants formal coverage
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the chip build, waivers in `rtl/lint/waivers.vlt` and the Makefile, each with its reason |
| `make test` | unit testbenches, then the top-level tests and program replays, closing with `N passed, N failed` |
| `make elab` | Yosys elaboration with checks for latches, logic loops, undriven and multiply driven nets |
| `make coverage` | merges the coverage data that the top-level runs of `make test` wrote and reports line and branch coverage per RTL file and in total, and the hits of every cover property. Fails under 90% unless `target coverage` is a known issue, and on a cover property never hit unless it is listed as `target cover.NAME` |
| `make mutants` | the 33 deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each run against its named test from one schemata build, failing on a survivor that is not waived |
| `make model` | the Murphi models (outside CI, needs the Debian package `rumur`) |
| `make formal` | the SymbiYosys proofs of the allocation queue and the CSB, the bounded check of the miss table (depth 8), their cover runs and the random runs of the three harnesses (`doc/formal.rst`) |
| `make synth` | full-size synthesis with the OpenROAD flow scripts for ASAP7 in `SYNTH_WORK` (default `/tmp/blsu-synth`), then `make timing` (outside CI) |
| `make timing` | OpenSTA setup report of the synthesized netlist at the slow corner |
| `make synth-unit UNIT=blsu_issue` | one unit synthesized alone with the block's settings and constraints in `UNIT_WORK` (default `/tmp/blsu-unit-UNIT`), then `make timing-unit`. `REDUCED=1` adds `BLSU_REDUCED`, and `UNIT_PARAMS="PipeIndex 1"` picks another instance (outside CI) |
| `make timing-unit` | the setup report of `make timing` for the unit's netlist |
| `make pnr` | placement and routing of every unit of the reduced build, one run each in `PNR_WORK` (default `/tmp/blsu-pnr`), three at a time (`PNR_PARALLEL`), then `make pnr-report` (outside CI) |
| `make pnr-report` | cells after synthesis, routed nets, router violations and setup and hold slack at both corners of every run, failing on any figure that is missing or not clean |
| `make pnr-lint` | lint and elaboration checks of the reduced build |
| `make gls-synth` | synthesis of the whole reduced block in `GLS_WORK` (default `/tmp/blsu-gls`) for the gate-level checks (outside CI) |
| `make gls-test` | one top-level run (`GLS_TEST`) on that netlist under Verilator, built from a copy in which every combinational cell is an assignment (`make gls-flat`) (outside CI) |
| `make gls-fault` | the same run on a scratch copy of the netlist with one gate inverted, which must fail (outside CI) |
| `make gls-reset` | every control output known after reset from X in Icarus, and unknown without reset (outside CI) |
| `make gls-reset-sat` | a SAT query on load pipe 1 of the flat netlist: its TLB request is low while its P1 valid flops are (outside CI) |
| `make gls` | `make gls-reset`, `make gls-test` and `make gls-fault` (outside CI) |

The top-level testbench is built with coverage, and `make test` gives each of
its runs its own data file in `build/tb/coverage`. A run started by hand
writes `coverage.dat` in the working folder unless
`+verilator+coverage+file+PATH` names another file.

CI aims at half an hour and must finish inside 120 minutes. `.ci/run` on a
clean clone with an empty `HOME`, pinned to two cores (`taskset -c 6,7`,
`JOBS=2 TB_JOBS=2`), passed in 4,245 s (71 minutes) on the sources of commit
ea1c8ce, on a shared machine whose memory ran short during part of the build.
The simulator builds of `make test` took 32 minutes of it, the runs of `make
test` 23, `make mutants` 14 (11 of them building the schemata copy), `make
formal` 76 s and lint, elaboration and coverage 1.5 minutes. The two-LSU
testbench was the longest build (27 minutes), because it is still compiled at
-O1 throughout, in two output groups. The top-level testbench built in 12
minutes beside it, and in 6.2 minutes (609 s of CPU time) alone.

Before commit ea1c8ce, Verilator grouped its output files by the number of
cores, and on two cores the test sequences of the top-level testbench went
into a group compiled at -O1, which gcc had not finished when it was stopped
after 36 minutes. The files are no longer grouped, and the test sequences are
compiled at -O0 beside the rest. The 8-core figure, 1,445 s (24 minutes) with
the default jobs and two syntheses running beside it, was measured before that
change.

Spike is not served by the package registries that this project can reach, so
the program replay uses QEMU's user-mode emulator (`qemu-riscv64`) as the
instruction-set simulator. It runs the same static programs and its log gives
every load value.
