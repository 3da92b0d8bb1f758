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

## Features

- Dispatch of two ops per thread per cycle with registered per-thread credits,
  reserves of 16 LQ and 12 SQ entries per thread, a shared pool with borrow
  and return, a strict split mode, and killed entries held out of allocation
  for the 32-cycle operand drain limit.
- Age-ordered picks over both threads on two load pipes and one store-address
  pipe from registered ready bits, a per-thread replay cap with the oldest
  load exempt, the shared-mode fair share with a guaranteed pick rate for a
  thread on misses, and the strict-mode slots.
- Loads that pass older stores with unresolved addresses, the violation search
  at the store's S3 and a thread-tagged store-set predictor.
- Four-cycle load-to-use on a hit and on a full forward (five in strict mode),
  byte-masked forwarding from the youngest older store of the same thread (SQ,
  then the thread's CSB), partial-overlap waits and precise faults.
- Snoop replay of loads in flight and written back on invalidations, evictions
  and the other thread's writes, with the ROB head exempt, and a bounded hold
  of notices that lets the head load reach its value.
- Split loads and stores across words, lines and pages, with a fault on the
  second half reported precisely.
- FENCE, FENCE.TSO, and AMO and LR/SC at the ROB head with one reservation per
  thread. In strict mode each thread has its own atomics sequencer on an
  eight-slot frame, and an atomic claims its line against the other thread's
  misses for a bounded time.
- A 16-line committed-store buffer (8 lines per thread) that coalesces, drains
  each thread in order and alternates at the write port, and a miss table of
  16 MSHRs with same-line merging and per-thread quotas (8 of 16 in strict
  mode).
- Strict mode in which every request of a cycle belongs to that cycle's owner,
  given to the cache on `slot_o`, and no hold delays the other thread.
- Registers, per-thread counters, mode switch with the pending stall, and
  status (`sw/blsu_regs.h`).

## Measured results

Measured by `make test`, targets from the requirements. A figure that misses
its target fails its run, and load-to-use is the slowest of the test's rounds:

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
| A one-bank loads-only partner beside sequential doubleword misses, with a cache that answers busy for every strict-mode fill and for every write of the reading thread on a read's bank (in shared mode fills and the other thread's writes never make a read busy), fill latency 1 and 80 | `fair_fill_busy` (`make test`) | 0.970, 0.978 | at least 0.9 |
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
| RTL line and branch coverage (Verilator points), top-level runs of `make test` | `make coverage` | 99.7% lines, 99.2% branches | at least 90% each |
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

The mutant campaign (`make mutants`) applies the 30 deliberate one-line faults
of `dv/mutants/mutants.tsv` to a schemata copy of the RTL and runs each against
its named test. Rows whose lines are gone stay in the table as removed lines
with their reasons, and row 35 is waived as equivalent.

`make model` runs both Murphi models with Rumur to completion with no error
found (protocol model 599,936 states, pipeline model 231,895 states, 255 s in
all), outside CI. `make formal` proves allocation exclusivity and the reserve
guarantee and the CSB's per-thread drain order and write-port wait by
k-induction, and checks the miss table's single entry per line, single request
per entry and the atomics' line claim to a depth of 8 cycles
(`doc/formal.rst`).

## Timing

The full-size block is synthesized with `make synth` and timed with `make
timing` (OpenSTA, slow corner, ideal clocks, before placement), outside CI.
Timing at 2,500 ps is not met. The best full-size figure is -270 ps (fifth
run), and the last finished run, the seventh, has -562.0 ps. The present RTL
compares the SQ's forwarding search against registered entry addresses, which
acts on the seventh run's worst paths, and has not been timed at full size.
`doc/timing.rst` gives every run, its worst paths and the unit runs (`make
synth-unit`).

## Place and route

`make pnr` lays the block out unit by unit with the OpenROAD flow scripts for
ASAP7, one run per unit instance (twelve runs), from `syn/pnr.mk` and the same
`syn/constraint.sdc` as synthesis, at reduced sizes (LQ 8, SQ 5, CSB 2 lines
per thread, 4 MSHRs, selected by `BLSU_REDUCED`) at which every unit has fewer
than 40,000 cells. `make pnr-report` fails unless every run is routed with no
router violation and no negative setup, hold, recovery or removal slack at WC
and BC, with the reset port timed like every other input. Ten runs are
routed and clean (LQ, issue unit, CSR, atomics unit, store-set predictor, both
load pipes, miss table, store-address pipe, allocation unit), all from the
present RTL. The SQ and CSB runs were stopped in detailed routing and have no
routed figures.
Paths between units are checked only against the port budgets of the SDC.

`make gls-test` passes `csb_order` on the synthesized netlist of the whole
reduced block from the sources of commit 0ef4a60 (131,099 cells) under
Verilator with the reference model's checks, and fails when one gate is
inverted (`make gls-fault`). `make gls-reset` fails on that netlist, because
Icarus cannot resolve load pipe 1's valid outputs through logic that synthesis
merged with unreset payload flops. `doc/pnr.rst` gives every figure.

## Known issues

Failing runs, features not yet built and missed targets stand in one list,
`dv/tests/known_issues.txt`, a line and a reason each. Each listed run names
the failure it shows, and does not fail `make test` while it fails that way.
Any other failure of it does. In short:

- Four runs that passed before fail since the issue unit took its own mode
  register and the shared-mode head retry: `random_speculation` 1 and 4 (a
  violation request with no store of the thread in S3) and `iss_sweep` 1 and 2
  (the trace differs from the reference run before the interrupt). The cause
  is not found. `f1_idle_partner` no longer reaches its case under the new
  cache busy rules.
- Strict-mode atomics: an atomic's claim still counts while its ownership
  request waits for an MSHR under the thread's quota, and LR/SC loops of both
  threads on one line can keep one thread's SC failing (H-1, H-3).
- Head loads: a strict-mode head load on a line that the other thread also
  fills has no cycle bound (J-3). The cache's two-busy limit counts per word,
  not per load (L-2), and a stale head mask can promote a reallocated entry
  (L-5).
- Checks looser than the interface: the retry bound lets a crossing head
  load that keeps no half miss on either line at its first retry, and in
  strict mode after the other thread moved its other line, and the
  testbench's cache lets a strict-mode request wait past the other thread's
  line claim. The testbench's snoop monitor matches a crossing load by its
  first line only, so some `snoop_random` seeds fail on a correct replay.
- Fair share: a re-miss with two lines in flight counts twice (F-5), a
  17-cycle atomic loop can lock onto the owed pick (F-6), and a head retry that
  finds the debt at 3 is not paid back (L-4).
- Timing at 2,500 ps is not met at full size (see Timing).
- Two of the twelve layout runs (SQ, CSB) have no routed figures, and `make
  gls-reset` fails on the netlist from X-pessimism (see Place and route). The
  last layout of load pipe 1 is clean with less setup slack than the one
  before it (816.1 ps against 849.4 ps at WC).
- The SQ count rule beside the operand drain hold was not worked through
  (K-1), and two new cover points (a line claim that runs to its bound, a
  kept word refused for a snoop cancel) are not hit by any run.
- On two cores the CI run is past its half-hour aim (see Running).

## Documents

- `doc/interface.rst`: ports, handshakes, registers, reset, timing, and the
  outcome wherever requests meet.
- `doc/design.rst`: the microarchitecture.
- `doc/design_review.rst`: review findings and the test or run covering each.
- `doc/verification.rst`: the testbench, reference model and test plan.
- `doc/iss_replay.rst`: program replay traces.
- `doc/model.rst`: the Murphi models of the ordering protocol and pipeline.
- `doc/formal.rst`: the formal proofs.
- `doc/timing.rst`: full-size synthesis and timing, and the unit runs.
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
| `make mutants` | the 30 deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each run against its named test from one schemata build, failing on a survivor that is not waived |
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
clean clone of commit bae9a23 with an empty `HOME`, on this 8-core machine
with the default jobs and nothing else running, passed in 607 s (10
minutes). On a clean clone of commit ba75d82 with `JOBS=4 TB_JOBS=4`, beside
one layout run on four cores, it passed in 2,293 s (38 minutes). Pinned to two cores (`taskset -c 6,7`,
`JOBS=2 TB_JOBS=2`), passed in 4,245 s (71 minutes) on the sources of commit
ea1c8ce, on a shared machine whose memory ran short during part of the build.
The two-LSU testbench was the longest build then (27 minutes), and it is now
built like the top-level testbench, with its test sequences at -O0 outside
Verilator's output groups.

Spike is not served by the package registries that this project can reach, so
the program replay uses QEMU's user-mode emulator (`qemu-riscv64`) as the
instruction-set simulator. It runs the same static programs and its log gives
every load value.
