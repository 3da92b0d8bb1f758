Place and route
===============

We place and route the block with the stock OpenROAD flow scripts for ASAP7, from
the same RTL, synthesis settings and constraints as the full-size synthesis.
Every layout run must stay under 40,000 cells after synthesis, far fewer than
the block has at any useful size, so the block is laid out unit by unit, at a
reduced set of queue and table sizes. Every other parameter, the
pipelines and the port timing are those of the chip build.

Reduced sizes
-------------

The sizes live in ``blsu_pkg``. Defining ``BLSU_REDUCED`` selects the reduced set.
The chip build defines nothing and is unchanged.

=====================  ==========  =======
Parameter              Chip build  Reduced
=====================  ==========  =======
``LqEntries``          64          8
``LqReserve``          16          2
``SqEntries``          48          5
``SqReserve``          12          1
``CsbEntries``         8           2
``MshrEntries``        16          4
``MshrQuotaShared``    12          3
``SsitEntries``        256         16
``StoreSets``          64          8
=====================  ==========  =======

The LQ and SQ set the sizes. We synthesized every unit alone with ``make
synth-unit REDUCED=1``, first at the earlier reduced sizes (LQ 16, SQ 12), where
the whole block had 212,281 cells, and then with smaller queues. The last
column comes from the synthesis step of ``make pnr``.

===========  ================  ================  ===============
Unit         LQ 16, SQ 12      LQ 8, SQ 6        LQ 8, SQ 5
===========  ================  ================  ===============
LQ           68,102            33,615            34,276
SQ           76,686            40,447            33,282
===========  ================  ================  ===============

Every other unit is far below the limit (the table under Results). An SQ of six
entries is still past 40,000 cells, and four would be a power of two, which
makes the range checks on SQ indices constant (Verilator flags them), so the SQ
has five. The LQ reserve keeps the chip build's quarter of the queue per thread,
and the SQ reserve is one entry.
``make pnr-lint`` runs Verilator ``-Wall``, slang ``-Wextra`` and the Yosys
elaboration checks on the reduced build, and all three are clean.

The top-level testbench runs at these sizes. Built on the reduced RTL with
``make tb-build TB_COVERAGE= TB_RTL_ARGS="+define+BLSU_REDUCED -f rtl/blsu.f"``, it passes
``csb_order``, ``miss`` and ``reset`` (run 1) and ``random`` (run 2). ``fwd_full``
fills the chip build's queues with commit held off and cannot run on them.

Split
-----

Each unit instance of ``blsu_top`` is one run, with the parameters that
``blsu_top`` gives it. The two load pipes are separate runs (``PipeIndex`` 0 and
1). ``blsu_top`` itself holds no flip-flops. Its own logic, the mux that gives
cache read port 0 to the atomics unit and the invalidation port's ready, is part
of the 248 cells that the whole-block synthesis leaves in ``blsu_top`` and is not
laid out.

=============  ==================  ===================
Run            Module              Parameters
=============  ==================  ===================
lq             ``blsu_lq``
sq             ``blsu_sq``
csb            ``blsu_csb``
issue          ``blsu_issue``
csr            ``blsu_csr``        ``EventSources`` 5
atomic         ``blsu_atomic``
storeset       ``blsu_storeset``
load_pipe0     ``blsu_load_pipe``  ``PipeIndex`` 0
load_pipe1     ``blsu_load_pipe``  ``PipeIndex`` 1
miss           ``blsu_miss``       ``Requesters`` 4
sta_pipe       ``blsu_sta_pipe``
alloc          ``blsu_alloc``
=============  ==================  ===================

A unit's ports take the block's port constraints, so a path that crosses units
is checked only as far as its share of the cycle at each port (500 ps of
outside logic on either side). The worst setup path of the whole reduced block
after synthesis (265.7 ps of slack at WC, ``make gls-synth``) runs from
``fill_mshr_i`` through the miss table, the CSB and a load pipe into the LQ
entries' ready flops, across four runs, and is not covered by them.

Flow
----

``make pnr`` runs the flow once per unit in ``PNR_WORK/RUN`` (default
``/tmp/blsu-pnr``), three runs at a time (``PNR_PARALLEL``) on two cores each
(``PNR_CORES``). Every run uses ``syn/pnr.mk``, which includes the synthesis
configuration, adds the define and names the unit. ``make pnr-report`` then runs
``syn/pnr_report.tcl`` on every routed unit and ``syn/pnr_check.py`` on all of
them.

* Synthesis as in ``make synth`` (slang front end, hierarchical, SS corner).
* Floorplan at 45 % core utilization with a first setup repair, then global
  placement at a target density of 0.55, resizing and detailed placement.
* Clock tree synthesis with setup and hold repair over both corners, with a
  hold margin of 10 ps.
* Global routing with repair, then detailed routing.

To shorten a run, global placement is not timing driven, repair skips its
last-gasp round, and the stages write no metrics reports. Hold is repaired on
estimated wires, so the margin covers the difference to the extracted ones.

The report script extracts parasitics with OpenRCX, counts every signal net with
two or more pins that has no wire, runs the flow's own routed-design check, and
reports the worst setup and hold slack at both corners with propagated clocks,
and the worst recovery and removal slack at the reset pins of the registers.
The checker fails a run when it has 40,000 cells or more after synthesis, when a
net is unrouted, when the router's last violation count is not zero, when a
slack is negative, or when any of these figures is missing from the reports.

=======  ==============  ===============
Corner   Libraries       Conditions
=======  ==============  ===============
WC       ASAP7 RVT, SS   0.63 V, 100 C
BC       ASAP7 RVT, FF   0.77 V, 25 C
=======  ==============  ===============

``make synth-unit UNIT=MODULE`` synthesizes one unit alone with the same
configuration and constraints, at the chip build's sizes unless ``REDUCED=1`` is
given, and ``make timing-unit`` gives its setup report as ``make timing`` does
for the block.

Constraints
-----------

``syn/constraint.sdc`` serves synthesis and layout, of the block and of every
unit, since each unit's clock and reset ports are ``clk_i`` and ``rst_ni`` as
the block's are.

==================  ===========  ==============================================
Item                Value        Reason
==================  ===========  ==============================================
Clock ``clk_i``     2,500 ps     400 MHz
Input delay, max    500 ps       logic outside takes 20 % of the cycle
Input delay, min    50 ps        the fastest outside path, one register's
                                 clock-to-output or a short wire
Output delay, max   500 ps       as for inputs
Output delay, min   50 ps        as for inputs
Port reference      clock pin    port delays count from the clock's arrival
                    of a         at one of our own registers, since the
                    register     registers outside sit on the same clock tree
``rst_ni``          port delays  released on a clock edge outside the block, so
                    as above     its release is timed by the recovery and removal
                                 checks of every asynchronously reset register,
                                 and its paths through logic as data paths
==================  ===========  ==============================================

Before the clock tree is built the reference changes nothing. The first layout
runs counted port delays from the ideal clock edge instead. With propagated
clocks every input-to-register path then had to make up the whole insertion
delay as hold margin. The LQ started its hold repair at -218 ps over 2,459
endpoints and stopped at the resizer's buffer limit (7,308 hold buffers, -166 ps
left), and the CSB and SQ needed 2,210 and 6,983 hold buffers, about 5 % and
12 % of their area.

Gate-level checks
-----------------

The gate-level checks read a netlist of the whole block at the reduced sizes, which
``make gls-synth`` writes with the synthesis settings of the layout runs
(``GLS_WORK``, default ``/tmp/blsu-gls``).

``make gls-test`` runs one top-level test on the netlist under Verilator, checked
by the reference model as in ``make test``. The netlist is used at the reduced
sizes above. No smaller set was tried, because the build at these sizes takes
minutes.

Verilator cannot take the netlist as synthesized. On the netlist alone it was
still deciding how to inline the cell instances after 15 minutes, and on a copy
with every cell flattened into its gates by Yosys the testbench build reached
3.1 GB and was stopped by the kernel for memory. ``make gls-flat`` therefore
writes a copy of the netlist in which the output of every combinational cell is
one assignment, composed from the gates of the library's own model of that cell
(``dv/gls/cell_assigns.py``). The models are
read from copies without their specify blocks and the unused sequential tables
at the end of each file. The flip-flops stay cells and every unit keeps its
module. ``dv/gls/flat_check.py`` then fails the build if a combinational cell is
left or a flip-flop is missing. The flip-flops run on models of our own in
``dv/gls/asap7_seq_verilator.v``, because the library's take their inputs through
the delayed signals of timing checks, which Verilator ignores. The C++ is
compiled at ``-O0`` with ``GLS_JOBS`` parallel jobs, and every step's wall time
is written to ``gls_times.txt`` in the build folder.

The run is ``csb_order`` with seed 36 (``GLS_TEST``), with every flip-flop
started at a random value. Both threads drain runs of stores to a few lines,
with some loads among them, and the run passes only if each thread's line writes
follow its store order, every load value and completion matches the reference
model, the final memory is the model's, the recorded execution obeys RVWMO and
the load, store and dropped-operand counters agree.

Some tests read internal state of the block, which the netlist does not keep,
so the build takes a copy of the testbench's top in which those tests fail at
once: the fair-share tests (``dv/gls/gls_fair.svh``), the corner tests
(``dv/gls/gls_corner.svh``) and the snoop test that reads the LQ's violation
request. The ``BLSU_GLS`` define makes ``fairness`` fail the same way.

``make gls-fault`` shows that the run can fail. It inverts the gate that drives
data bit 0 of the CSB's line write in a scratch copy of the flat netlist
(``dv/gls/plant_fault.py``), builds that copy and requires the same run to fail.

``make gls-reset`` generates a small Icarus testbench from the netlist's ports.
Icarus starts every register at X and runs the library's own models, UDP tables
included. The bench holds every input other than the clock at zero, asserts
reset for four cycles, and checks that every control output is known at the end
of reset and for 16 cycles after it. The control outputs are every ``*valid_o``,
``*ready_o`` and ``*busy_o`` port, the credits, the status counts and the slot
owner (13 ports). A second run of the same bench without reset must report
unknown outputs, which shows that the check can fail.

Results
-------

Every run below was synthesized from the RTL that the repository holds now. The
figures are from ``make
pnr-report``, in ps with propagated clocks, and recovery and removal are the
checks at the reset pins:

==========  ======  ======  ========  ===  ========  =======  ========  =======  ========  =======  ========  =======
Run         Cells   Nets    Unrouted  DRC  Setup WC  Hold WC  Recovery  Removal  Setup BC  Hold BC  Recovery  Removal
                                                              WC        WC                          BC        BC
==========  ======  ======  ========  ===  ========  =======  ========  =======  ========  =======  ========  =======
lq          34,551  38,007  0         0    248.6     28.8     1,708.2   41.1     986.3     32.5     1,799.5   47.8
issue       4,178   5,108   0         0    250.3     30.0     1,741.9   38.3     933.2     26.3     1,843.7   41.8
csr         8,261   10,130  0         0    1,190.5   33.1     1,573.3   42.8     1,621.1   34.3     1,738.6   46.6
atomic      8,059   9,502   0         0    765.1     38.2     1,895.8   38.2     1,166.2   37.4     1,950.6   41.4
storeset    3,992   4,893   0         0    941.2     34.2     1,848.4   40.9     1,239.0   40.7     1,912.3   44.8
load_pipe0  5,601   8,120   0         0    717.7     35.9     1,913.7   76.7     1,143.9   37.0     1,965.2   57.2
load_pipe1  4,324   6,819   0         0    816.1     32.5     1,897.5   64.3     1,186.0   41.9     1,953.3   49.2
miss        4,782   5,479   0         0    196.2     41.6     1,949.9   41.6     914.1     44.9     1,978.9   44.9
sta_pipe    963     1,685   0         0    1,101.7   31.9     1,987.3   31.9     1,318.4   30.8     1,992.8   38.6
alloc       1,321   1,588   0         0    836.9     38.5     1,812.3   51.6     1,189.7   43.7     1,897.0   50.5
==========  ======  ======  ========  ===  ========  =======  ========  =======  ========  =======  ========  =======

The two load pipe runs are separate netlists. The kept word of a crossing head
load exists only for ``PipeIndex`` 0, and the synthesized netlist of
``load_pipe0`` has 771 lines that name ``keep_data_q`` where that of
``load_pipe1`` has none.

The LQ and both load pipe runs were made after the load pipes began to report a
busy second half in their result. Each load pipe run took 30 minutes on one
core, and the LQ run took 41 minutes on four cores from synthesis to its routed
block. Load pipe 1's worst setup path at WC
(816.1 ps) runs from ``sq_found_i`` to ``load_wb_o``, port to port, and does
not pass through the new bit. That run has 33.3 ps less setup slack at WC than
the layout before it, and the LQ has 39.9 ps less at BC. The known issues list
this.

The runs shared one machine of 8 cores and 24 GB. Each ran on one to three
cores (``PNR_CORES``), started as memory allowed rather than three at a time.
With eleven runs at once the kernel stopped the LQ and SQ runs for memory in
their first detailed routing, and both were run again from their global
routing. The LQ's detailed routing took 70 minutes on three cores, with a peak
of 11.0 GB, and reached no violation in its sixth iteration. The SQ's, on four
cores, ended its first iteration with 13,936 violations and was stopped in its
second. The CSB run finished its first iteration
of detailed routing with 12,715 violations after 36 minutes on two cores, and
was stopped in the second to free memory for the LQ and CSR runs. The SQ and
CSB runs have no routed figures:

==========  ======  ===================================================
Run         Cells   State
==========  ======  ===================================================
sq          33,282  placed, clock tree and global routing done,
                    detailed routing stopped in its second iteration
csb         25,098  placed, clock tree and global routing done,
                    detailed routing stopped in its second iteration
==========  ======  ===================================================

The gate-level checks ran on a netlist of ``make gls-synth`` from the sources of
commit 0ef4a60: 131,099 cells (16,033 um2), 11,076 of them flip-flops, with
312.2 ps of setup slack at WC and no negative slack (``make timing-unit``, ideal
clocks). The layout runs above are of later sources, and a netlist of the
present sources will differ.

==============================================  ==========================================
Step                                            Result (first build, second build)
==============================================  ==========================================
``make gls-synth``                              41.5 minutes in Yosys
``make gls-flat``                               2 s and 3 s, 120,023 cells as assignments
Verilator on the flat netlist and testbench     130 s and 143 s, 1,131 MB peak
C++ compile at ``-O0``, two jobs                921 s and 413 s
``make gls-test`` (``csb_order``, seed 36)      passes, 478 cycles in 0.9 s and 2.2 s
``make gls-fault``                              the run fails, build 327 s and 356 s
``make gls-reset``                              fails, 48 unknown output reports, 81 s
``make gls-reset-sat``                          proved, 10 s
==============================================  ==========================================

Both builds read the same netlist, the second in an empty build folder. The
times were taken on a shared machine with a load average of 23 to 45, so they
are upper bounds. The ``csb_order`` run wrote back 20 loads, committed 211
stores and loads and made 183 line writes, and every check of the reference
model passed. On the copy with the planted fault the run fails in cycle 23,
where a line write of thread 1 matches none of its committed stores. That build
takes about 3 minutes in Verilator and 2 to 3 minutes of compile, because only
the two compile groups that hold the inverted gate differ from the clean
build's. The clean binary also passes six more runs of the top-level list,
started with ``dv/scripts/run_tests.py`` on those lines alone: ``random`` runs
2, 7 (miss profile) and 11 (strict mode), and run 1 of ``reset``, ``miss`` and
``write_miss``.

``make gls-reset`` no longer passes on this netlist. At the end of reset Icarus
reports ``tlb_req_valid_o`` of load pipe 1 unknown. After reset it stays
unknown for all 16 checked cycles, as does ``cache_rd_valid_o`` of the same
pipe, and ``load_wb_valid_o`` is unknown in 15 of them. Synthesis merged the
pipe's P1 valid with its flush compare, which reads ROB IDs from payload flops
that are not reset, and Icarus cannot resolve the resulting unknowns.

``make gls-reset-sat`` runs a Yosys SAT query on the flat netlist's load pipe 1
module (``dv/gls/reset_sat.py``). It proves that ``tlb_req_valid_o`` is low
whenever ``p1_valid_q`` and ``p1_high_q`` are low, whatever the other flops and
inputs hold, and it finds that the output can rise without those two values, so
the query can fail. The unknown at the end of reset is therefore pessimism of
the four-state simulation rather than a missing reset. We did not trace the
unknowns after reset, which are likely the same value clocked into the P2
stage. Run on its own, the bench without reset reports 204 unknown outputs. The
same check passed on the netlist of an earlier revision (129,292 cells).
