Synthesis and timing
====================

We synthesize the full-size block with ``make synth`` (OpenROAD flow scripts,
ASAP7, hierarchical Yosys synthesis and ABC), outside CI, and ``make timing``
reports its setup timing with OpenSTA on the synthesized netlist at the slow
corner with ideal clocks. The clock is 2,500 ps, every input arrives 500 ps
after the clock edge and every output must be ready 500 ps before it, from
``syn/constraint.sdc``. The SDC has no timing exception. The netlist is not
placed, so the repair of long nets after placement has not been run on it.

One unit can be synthesized and timed alone with the same settings and
constraints by ``make synth-unit UNIT=NAME`` and ``make timing-unit``. A unit
alone sees every port at 500 ps in and out, so its figures do not show a path
that crosses units. A full run takes two to three hours on the shared build
machine, a unit run a few minutes to an hour.

Full-size runs
--------------

Timing is not met. Every run is of the RTL at the time, from ``make synth``.

==========================================================  ===========  ===========  =============
Run (RTL at the time)                                       Cell area    Worst slack  TNS
==========================================================  ===========  ===========  =============
1, first RTL                                                69,573 um2   -818 ps      -353,886 ps
2, before loads passed stores                               69,870 um2   -431 ps      -148,164 ps
3, loads passing stores and the store-set predictor         86,972 um2   -947 ps      -343,828 ps
4, snoop replay, strict-mode hold stage, registered         95,092 um2   -409 ps      -29,849 ps
store-set prediction
5, atomics, split accesses, the allocation unit's copy of   108,038 um2  -270 ps      -59,507 ps
the release vector, the miss table's fill flag
6, strict-mode, atomics, split-store and fair-share         107,172 um2  -305.5 ps    -43,005.5 ps
changes after the fifth run
7, split SQ search, SSIT-hit pick and PC folds (without     101,362 um2  -562.0 ps    -318,087.4 ps
the head-load hold and the last atomics and fair-share
changes)
==========================================================  ===========  ===========  =============

An eighth run, of the sources at the start of the latest changes (the seventh
run's RTL with the head-load hold and the per-thread atomics and fair-share
changes), was stopped unfinished after three hours, most of the last hour in
ABC on the issue unit. A run of the issue unit alone (``make synth-unit
UNIT=blsu_issue``) on the RTL with its own mode register was in ABC after two
hours as well.

The best figure is the fifth run's, -270 ps. The present RTL, with the SQ
compare from registered entry addresses, the line claim of strict-mode
atomics, the kept word of a crossing head load and the issue unit's head
retry, has not been synthesized at full size.

Worst paths
-----------

The fifth and sixth runs failed from load pipe 0's P3 physical address
through the SQ's forwarding search (48-entry address compare and youngest-older
select) into the LQ entries' ready flops. The split search of the seventh run
moved the compare into P2, but the compare took the address that the
store-address pipe writes in the same cycle, so the TLB answer drove every
entry's compare through one gate. OpenSTA on the seventh run's netlist, with
every failing endpoint reported (4,837), gives five groups:

=========================================  =====  ===========  =================================
Endpoints of the seventh run               Count  Worst slack  Path
=========================================  =====  ===========  =================================
P2 match flops of both forwarding          288    -562.0 ps    store-address pipe's TLB answer
searches                                                       through each entry's next-cycle
                                                               address
SQ entries' address, mask and fault flops  4,489  -251.9 ps    the same TLB answer through one
                                                               gate that drives every entry
CSR's strict-mode, slot and status flops   3      -149.4 ps    SQ release vector (one inverter,
                                                               266 loads, 1,103 ps) through
                                                               the SQ counts
``replay_o``                               17     -143.2 ps    ``commit_tag_i`` through the
                                                               LQ's replay select
CSB entries' mask flops                    40     -16.4 ps     an SQ entry's thread flop through
                                                               the transfer pick into the merge
=========================================  =====  ===========  =================================

The present RTL acts on the first three groups. The P2 compare reads only the
registered entry addresses, and each load pipe has one compare of its own
against the address written in S2. Each SQ entry takes its own gated copy of
the S2 write, so the buffering is inside the SQ. The SQ counts are registered
from the entries held in the next cycle, which takes the release vector off
the path into the CSR. The last two groups are untouched. The worst path of
the LQ alone is the ``replay_o`` path above.

Changes made for timing
-----------------------

The paths of the earlier runs led to these changes, none of which changed a
latency or a throughput figure:

- The ready bits that the pickers read come from flops, a pick sets a
  registered mark, and the store-set check reads a registered SQ vector (the
  second run's path through the LQ's older-store check and both picks).
- The store-set prediction is registered in the LQ before its entries take it,
  and the waits are counted from a registered flag (the third run's path from
  the SQ's release vector through the LFST into the LQ, -947 ps).
- The allocation unit registers its own copy of the SQ's release vector from
  the SQ's next-cycle vector, so the credits no longer wait for the release net
  (the fourth run's worst path, -409 ps).
- The miss table flags a request that joins the entry filled in the same
  cycle, so the CSB and the atomics unit start their ownership hold from a
  flag rather than from a compare with the fill (the fourth run's path into
  the invalidation port's ready).
- The SQ compares the load's address with its entries in P2 (in strict mode
  the hold stage) and registers the matches, so P3 starts the youngest-older
  select from flops (the fifth and sixth runs' path from load pipe 0's P3
  address through the SQ into the LQ's ready flops, -305.5 ps).
- The SQ reports whether its forwarding source's data arrives or the source is
  freed in P3 from its one-hot select, so the LQ's same-cycle wake no longer
  decodes the SQ index.
- A load whose PC hits the SSIT is picked as usual, and P3 turns its outcome
  into a store-set wait only while the named store is unresolved, which gives
  back the cycle of load-to-use that the fourth run's change cost.
- The LQ and SQ entries keep an 8-bit fold of the op's PC instead of the PC,
  about 6,700 flops fewer at full size.

Unit runs
---------

Each changed unit of the present RTL was synthesized alone. Every figure is
from ``make synth-unit UNIT=NAME`` at full size, with the ports at 500 ps in
and out.

========================  ========================  ========================
Unit                      Before the latest change  Present RTL
========================  ========================  ========================
``blsu_sq``               +196.6 ps, 33,630 um2     +59.8 ps, 33,498 um2
``blsu_load_pipe``        +1,052.0 ps, 677 um2      +925.9 ps, 860 um2
``blsu_lq``               -42.8 ps                  -119.7 ps (TNS -951.3 ps)
``blsu_miss`` (4          -66.7 ps, 2,022 um2       -50.0 ps (TNS -81.6 ps)
requesters)
``blsu_atomic``           not run                   +1,071.7 ps, 1,049 um2
``blsu_sta_pipe``         +1,189.8 ps, 192 um2      unchanged
``blsu_issue``            -342.5 ps (TNS            not finished
                          -1,128.7 ps)
========================  ========================  ========================

The load pipe's worst path runs from the SQ's answer to ``load_wb_o`` in both
runs, and the kept word of a crossing head load adds its flops. The SQ's new worst path runs from ``operand_i`` through the completion pick to
``complete_o``, logic the change does not touch. The LQ's runs from
``commit_tag_i`` through the replay select to ``replay_o``, an input-to-output
path with 500 ps of outside logic on each side, in both runs. The miss table's
worst path is ``req_i`` to ``resp_o`` in both of its runs. With the line claim
it had +4.5 ps, and the claim's pause input, which the path does not use, made
the same logic map to -50.0 ps. The claim's inputs reach the miss request port
with 500.5 ps of slack. The issue
unit's run on the RTL with its own mode register was still in ABC after two
hours, so the figure of the present issue unit is not known. Its figure before
came from seven port-to-port paths from ``config_i``'s strict-mode bit to
``load_pick_o``, which the mode register takes off the port.

A unit alone sees every port at 500 ps, so these figures do not show a path
that crosses units, such as the SQ's fanout of the S2 write or the release
vector, which failed only in the full-size runs.
