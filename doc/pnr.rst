Place and route
===============

We place and route the block with the stock OpenROAD flow scripts for ASAP7, from
the same RTL, synthesis settings and constraints as the full-size synthesis. The
full-size block synthesizes to about 95,000 um2 of cells, far past 40,000 cells,
so the layout runs use a reduced set of queue and table sizes. Every other parameter, the pipelines
and the port timing are those of the chip build.

Reduced sizes
-------------

The sizes live in ``blsu_pkg``. Defining ``BLSU_REDUCED`` selects the reduced set.
The chip build defines nothing and is unchanged.

=====================  ==========  =======
Parameter              Chip build  Reduced
=====================  ==========  =======
``LqEntries``          64          16
``LqReserve``          16          4
``SqEntries``          48          12
``SqReserve``          12          3
``CsbEntries``         8           2
``MshrEntries``        16          4
``MshrQuotaShared``    12          3
``SsitEntries``        256         16
``StoreSets``          64          8
=====================  ==========  =======

The reserves keep the chip build's ratio of a quarter of each queue per thread.
The SQ has 12 entries rather than 16 because a power of two would make the range
checks on SQ indices constant (Verilator flags them), and 48 is not a power of two
either. ``make pnr-lint`` runs Verilator ``-Wall``, slang ``-Wextra`` and the Yosys
elaboration checks on the reduced build, and all three are clean.

We found no RTL assumption that breaks at these sizes, but some tests assume the
chip build's queues. ``fwd_full`` dispatches 16 stores and 48 loads on one
thread with commit held off, which the reduced queues cannot hold, so it stops
with no commit for 5,000 cycles. ``csb_order``, ``miss``, ``reset`` and ``random`` (seed 2) pass on
the reduced RTL.

Flow
----

``make pnr`` runs the flow in ``PNR_WORK`` (default ``/tmp/blsu-pnr``) with
``syn/pnr.mk``, which includes the synthesis configuration, adds the define and
sets the options below. It then runs ``syn/pnr_report.tcl`` on the routed block
and ``syn/pnr_check.py`` on its output. Every step runs on two cores
(``PNR_CORES``).

* Synthesis as in ``make synth`` (slang front end, hierarchical, SS corner).
* Floorplan at 45 % core utilization with a first setup repair, then global
  placement at a target density of 0.55, resizing and detailed placement.
* Clock tree synthesis with setup and hold repair over both corners.
* Global routing with repair, then detailed routing.

To shorten a run, global placement is not timing driven, repair skips
its last-gasp round, and the stages write no metrics reports.

The report script extracts parasitics with OpenRCX, counts every signal net with
two or more pins that has no wire, runs the flow's own routed-design check, and
reports the worst setup and hold slack at both corners with propagated clocks.
The checker fails when a net is unrouted, when the router's last violation count
is not zero, when a slack is negative, or when any of these figures is missing
from the reports.

=======  ==============  ===============
Corner   Libraries       Conditions
=======  ==============  ===============
WC       ASAP7 RVT, SS   0.63 V, 100 C
BC       ASAP7 RVT, FF   0.77 V, 25 C
=======  ==============  ===============

Constraints
-----------

``syn/constraint.sdc`` serves both synthesis and layout.

==================  ===========  ==============================================
Item                Value        Reason
==================  ===========  ==============================================
Clock ``clk_i``     2,500 ps     400 MHz
Input delay, max    500 ps       logic outside takes 20 % of the cycle
Input delay, min    50 ps        the fastest outside path, one register's
                                 clock-to-output or a short wire
Output delay, max   500 ps       as for inputs
Output delay, min   50 ps        as for inputs
``rst_ni``          false path   asserted asynchronously, released on a clock
                                 edge outside the block
==================  ===========  ==============================================

Gate-level checks
-----------------

Both checks read the netlist that synthesis writes for the reduced build
(``1_2_yosys.v`` in the flow's results).

``make gls-test`` builds the top-level testbench against the netlist under
Verilator, with the ASAP7 library's combinational models and flip-flop models of
our own in ``dv/gls/asap7_seq_verilator.v``. Verilator ignores the library's
timing checks, and the library's flip-flops take their inputs through the delayed
signals of those checks, so they cannot run there. The run is ``csb_order`` with
seed 36 (``GLS_TEST``). The ``BLSU_GLS`` define makes the fair-share test fail at
once, since it reads the issue unit's eligible vector, which the netlist does not
keep.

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

The figures below come from one run of the flow and of the gate-level checks on
the present RTL.

===========================================  ==============================
Figure                                       Reduced build
===========================================  ==============================
Cells after synthesis                        212,281
Cell area after synthesis                    25,511 um2
Flip-flops                                   16,734
Setup slack at WC after synthesis            -238 ps (ideal clocks, no wires)
Hold slack after synthesis (WC, BC)          31 ps, 31 ps
Setup slack at WC after the floorplan        -74 ps (before placement)
``make gls-reset``                           passes, 13 control outputs known
``make gls-reset`` without reset             204 unknown output reports
===========================================  ==============================

The worst path after synthesis runs from load pipe 0 into an LQ entry's ready
flop, as at full size.

What was not run to the end:

* Routing. On two cores of a shared machine, synthesis took 35 minutes, the
  floorplan 7 minutes and placement about an hour (25,385 um2 at 46 %
  utilization). Clock tree synthesis was running when the run was stopped. Its
  setup repair started from -1,394 ps of worst slack at WC with 1,216 failing
  endpoints, the worst at ``load_wb_valid_o[0]``. The routed figures (unrouted
  nets, router violations, and setup and hold slack at WC and BC after routing)
  are therefore not known.
* The top-level test on the netlist. Verilator took about 80 minutes to read the
  212,000-cell netlist with the testbench, and 13 of its 155 C++ files were
  compiled when the build was stopped, so ``make gls-test`` has no result.

The report script and the checker were run on the synthesized netlist, where
they fail as they should on unrouted nets and negative setup slack. They were
also run end to end on the flow's ``gcd`` example for ASAP7 with the same two
corners. There they found 494 routed signal nets, no unrouted net and no router
violation, and failed on that example's negative setup slack at its own clock.
