==================================
Dibbler-LLC Slice Synthesis Report
==================================

1. Setup
========

The slice is synthesized at the ASAP7 slow corner (SS, RVT cells) for one
clock of 2,500 ps with the constraints of ``syn/dbl_top.sdc``. Inputs arrive
500 ps after the clock edge and outputs are needed 500 ps before the next one.
The RAM wrappers place arrays of more than 4,096 bits in the PDK's fakeram and
fakeregfile macros, and smaller arrays stay in flops. Synthesis builds buffer
trees for every net with more than twelve loads, so each slack of sections 2
to 6 is the static timing of the synthesized netlist with estimated wires and
an ideal clock. The reset input is not timed before placement.

Two builds were synthesized, and the figures of sections 2 to 4 and 6 come
from one run of each on the RTL with the AR-issue pick of ``dbl_mshr_read``
described in section 5:

- the full-size slice, by ``make synth`` from ``rtl/dbl_full.f``
- the 128 KB slice, by ``make synth-layout`` from ``rtl/dbl_layout.f``

The 128 KB build is also laid out unit by unit (section 7). Cells are
counted by the unit instance that holds them. The row ``top`` holds the glue
of ``dbl_top`` and the logic that synthesis merged across unit borders. Slack
is in ps, and a path is named by its start and end registers.

2. Full-Size Slice
==================

The full-size build has 388,807 cells and 466 macros. Its worst slack is
-64.3 ps, in ``u_tag`` (section 6). The table below gives the figures of
each unit from ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 30 9 29

   * - Unit
     - Cells
     - Registers
     - Macros
     - Slack
     - Worst endpoint
   * - ``u_ingress``
     - 63,287
     - 8,639
     - 10 fakeregfile_64x64
     - 59
     - ``u_ingress.u_out.out_req_r[38]``
   * - ``u_idx``
     - 5,123
     - 1,003
     - none
     - 131
     - ``u_idx.g_skew[1].u_perm.stage1_r[2]``
   * - ``u_tag``
     - 59,589
     - 3,240
     - 48 fakeram7_2048x39
     - -64
     - ``u_tag.d_hit_r``
   * - ``u_repl``
     - 20,165
     - 3,725
     - 130 fakeregfile_128x64
     - 210
     - ``u_repl.u_draw.gen_count_r[41]``
   * - ``u_mshr``
     - 111,191
     - 12,096
     - 7 fakeregfile_32x46
     - 43
     - ``u_mshr.u_ent.u_step.phase_r[38][1]``
   * - ``u_data``
     - 103,452
     - 11,016
     - 256 fakeram7_256x256, 9 fakeregfile_128x64, 6 fakeregfile_32x46
     - 304
     - ``u_data.g_bank[3].g_half[1].u_ram.g_macro.g_row[9].g_col[0].g_256x256.u_macro.ce_in``
   * - ``u_csr``
     - 11,359
     - 2,413
     - none
     - 539
     - ``u_csr.u_walk.scan_r[11]``
   * - ``top``
     - 14,641
     - 
     - 
     - 
     - 

3. 128 KB Slice
===============

The 128 KB build has 298,521 cells and 78 macros. Its worst slack is
+51.1 ps, in ``u_ingress``, and no path misses the clock. The table below
gives the figures of each unit from ``make synth-layout``.

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 30 9 29

   * - Unit
     - Cells
     - Registers
     - Macros
     - Slack
     - Worst endpoint
   * - ``u_ingress``
     - 60,827
     - 8,639
     - 10 fakeregfile_64x64
     - 51
     - ``u_ingress.u_out.out_req_r[11]``
   * - ``u_idx``
     - 4,835
     - 971
     - none
     - 267
     - ``u_idx.g_skew[1].u_perm.stage1_r[22]``
   * - ``u_tag``
     - 45,977
     - 2,904
     - 24 fakeram7_128x64
     - 284
     - ``u_tag.d_hit_r``
   * - ``u_repl``
     - 14,086
     - 3,501
     - 6 fakeregfile_128x64
     - 322
     - ``u_repl.u_draw.gen_count_r[41]``
   * - ``u_mshr``
     - 103,979
     - 11,927
     - 7 fakeregfile_32x46
     - 121
     - ``u_mshr.u_ent.u_read.quota_self_r[8]``
   * - ``u_data``
     - 43,519
     - 10,960
     - 16 fakeram7_256x256, 9 fakeregfile_128x64, 6 fakeregfile_32x46
     - 557
     - ``u_data.g_bank[3].g_half[0].u_ram.g_macro.g_row[0].g_col[0].g_256x256.u_macro.ce_in``
   * - ``u_csr``
     - 10,757
     - 2,409
     - none
     - 660
     - ``u_csr.u_walk.rd_out_r[2]``
   * - ``top``
     - 14,541
     - 
     - 
     - 
     - 

4. Index Stages
===============

Each index function runs three rounds in each of its two stages. The table
below gives the worst slack of the paths that end in the stage registers of
``dbl_perm``, from the same two runs.

=====================================  ==============  =====================
Stage                                  ``make synth``  ``make synth-layout``
=====================================  ==============  =====================
Stage 1, rounds 0 to 2 (``stage1_r``)  131             267
Stage 2, rounds 3 to 5 (``stage2_r``)  838             874
=====================================  ==============  =====================

Stage 1 starts at the conflict engine state of ``dbl_tag``
(``u_tag.u_conf.state_r``) and stage 2 at the tweak register of stage 1
(``tweak1_r``). Both stages meet the clock, stage 1 of the full-size build
with the least margin (131 ps).

5. Timing Changes
=================

The table below gives the paths that were changed in the RTL. The slack
before comes from both builds synthesized from the RTL without the changes,
with the same script, constraints and settings.

.. list-table::
   :header-rows: 1
   :widths: 24 40 18 18

   * - Path
     - Change
     - Before (full, 128 KB)
     - After (full, 128 KB)
   * - ``i_req_domain`` to ``u_ingress.queue_head_r``
     - Whether a queue can take a link is computed from its own state. The
       last beat is linked behind the tail of every live queue, so the
       partition of the request only selects the queue to update.
     - -190, -220
     - -95, -140
   * - ``u_tag`` ready to the stage registers of ``dbl_idx``
     - An output skid register in ``dbl_idx``. The stages move whenever it is
       empty, and the late ready only loads its valid flag.
     - -7, 120
     - 498, 465
   * - ``i_axi_rid`` to the waiter chains and data RAMs
     - Read beats are registered at the AXI4 port in ``dbl_mshr``.
     - -120, 41
     - 981, 1,063
   * - ``i_apb_paddr`` to ``u_csr.pslverr_r``
     - The remaining room of the minimum sum is computed per partition from
       registers, so the address selects it and the written value meets one
       compare.
     - 214, 417
     - 603, 401
   * - ``u_ingress.queue_head_r`` to ``u_ingress.out_req_r`` and
       ``u_ingress.blocked_r``
     - Each queue head is also kept as a one-hot slot vector, so eligibility,
       the granted record and its successor are AND-OR selects instead of two
       64-to-1 multiplexers in series. The four round-robin picks run side by
       side, and the head's Read flag and the room flags are registered.
     - -314, -148
     - 67, 145
   * - ``u_ingress.u_credit.held_r`` to ``u_ingress.u_credit.quota_self_r``
     - The sum over all partitions of their unmet minimums is registered
       (``reserve_r``) a cycle ahead of the quota flags, with the returns of
       that cycle added exactly and its charge taken off only where the
       partition was below its minimum. The reserve in use is never below
       the true one, and shared credits wait two cycles after a minimum
       changes.
     - -0.8, -36
     - met, met
   * - ``u_repl.resolved_valid_r`` and ``u_mshr.u_ent.u_read.bind_part_r``
       to ``u_mshr.u_ent.u_read.held_r``
     - The age-matrix pick runs over the waiting entries alone, which are
       registered. A read whose victim resolves in the cycle enters a
       lowest-index pick that is used only when no waiting entry passes the
       quota. The quota of each entry, the resolution of each entry and the
       pick's partition come from registers or one-hot selects (section 5.1).
     - -300.6, -141.6
     - 370.4, 214.2
   * - ``u_ingress.u_credit.use_none_r`` to ``u_ingress.u_queue.slot_next_r``
     - The link behind each live tail is written whatever the grant of the
       cycle, so the grant no longer reaches the link enables.
     - 45.5, -6.1
     - 1,136.6, 1,076.3

After the read register, the worst path from any input port into
``u_mshr`` starts at ``i_axi_bid``, and that is the figure given for it.

The skid register changes no latency. A stalled request now waits in it, so
``dbl_idx`` holds one more request while the tag stage stalls. The read
register adds one cycle from the acceptance of a read beat at the AXI4 port
to its fill write and its forwarded response. These changes kept the
unloaded read-hit path at nine cycles.

The two-stage tag decision then registered the tag compare, the tracker
search, the victim candidate and the draw's region counts and ranks, and the
decision uses only registers. The tag stage went from -20 ps (full) and
+115 ps (128 KB) to +9 ps and +182 ps, and the retirement path it fed is
gone. The unloaded read-hit path is now ten cycles, the requirements' limit.
The metadata moved from flops into four banks of macros at 128 KB, which took
``u_repl`` from 128,758 cells to 11,386.

The conflict engine added to the tag stage first missed the clock by 207 ps
at 128 KB, on the count and ranks of its candidate mask, which were formed as
one running sum over all 24 candidates. The mask is now counted in groups of
four, and its worst path now has +332 ps. It takes ``u_tag`` at
128 KB from 19,818 cells to 36,365, mostly for the comparison of the 24
candidate entries against the entries the 32 trackers hold.

In both builds the paths of the tracker reserve are no longer among the ten
worst endpoints of ``u_ingress``.

5.1 Read Issue
--------------

The read issue of ``dbl_mshr_read`` picks the oldest eligible read and binds
its tracker in one cycle, as before, and it picks the same entry in every
cycle (``a_pick_reference`` compares each load with a pick over all requests
at once). The slack after the change comes from the same runs as sections 2
and 3, reported to the ``held_r`` endpoints. The worst path into ``held_r``
now starts at the entries' partition registers (full) and at the registered
quota (128 KB).

The pick was changed in two steps. Moving the waiting entries' pick onto
registers and keeping the pick one-hot into the counts took the worst path
of ``u_mshr`` off ``held_r``, but it then ended at the phase registers of
the miss entries (-249.6 ps at full size), through the encoded pick and its
decode in ``dbl_mshr_step``. The phase step now takes the one-hot pick, each entry's
quota is read from the four registered quota vectors, and ``dbl_mshr_wait``
registers each entry's resolution one pulse ahead. The worst path into the
phase registers now comes from the decision (``u_tag.d_first_r``), at +42.9
ps (full) and +228.4 ps (128 KB).

Two paths of ``dbl_mshr`` outside the read issue missed the clock in the runs
between these steps, because synthesis had built them as ripple chains over
the 40 entries. Both are now written as one-hot selects (section 6).

6. Failing Paths
================

The table below lists the paths that miss the clock in the runs of sections 2
and 3, and the paths that missed it in earlier runs.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Path
     - Slack (full, 128 KB)
     - Cause and state
   * - ``u_tag.cmp_set_r`` to ``u_tag.d_hit_r``
     - -64.3, 283.8
     - The tag compare into the hit flag of the decision stage. The RTL of
       ``dbl_tag`` was not changed. No endpoint of ``u_tag`` was below +81 ps
       (full) before the read-issue change, and this one had +40.6 ps in a
       run without the write-back pick change of section 6. It is not fixed.
   * - ``u_repl.resolved_valid_r`` to ``u_mshr.u_ent.u_read.held_r``
     - 370.4, 214.2
     - Missed by 300.6 ps and 141.6 ps before the read-issue change (section
       5.1).
   * - ``u_ingress.u_credit.use_none_r`` to ``u_ingress.u_queue.slot_next_r``
     - 1,136.6, 1,076.3
     - Missed by 64.7 ps at full size in an earlier run and by 6.1 ps at
       128 KB before the grant was taken off the link enables (section 5).
   * - ``u_tag.u_dec.dec_r`` to ``u_mshr.u_ent.u_chain.link_r``
     - 872.1, 828.5
     - Missed by 118.3 ps at full size in one run, through a priority chain
       that selected the tail of the merged entry. The tail is now OR-selected
       by the one-hot merge.
   * - ``u_mshr.u_ent.u_step.phase_r`` to ``u_mshr.u_wbb.older_r``
     - met, met
     - Missed by 3.5 ps at 128 KB in one run, through a priority chain that
       synthesis had built for the pick of the entries' own write-back
       requests and its address select. The pick is now one-hot, from a
       prefix search of log depth. The worst endpoints
       of ``u_mshr`` are +42.9 ps and +121.4 ps (sections 2 and 3).
   * - ``u_ingress.u_credit.held_r`` to ``u_ingress.u_credit.quota_self_r``
     - met, met
     - Missed by 0.8 ps and 36 ps in earlier runs. The reserve sum is now
       registered (section 5).

Synthesis trades spare time for area, so a path that is not changed can move
by some 100 ps between runs of slightly different RTL. The tag compare above
is such a path.

7. Layout
=========

The 128 KB build has about 244,000 cells, far past the 40,000 cells that the
layout flow takes as one block, so it is laid out unit by unit. Each of the
seven units is synthesized from ``rtl/dbl_layout.f`` with itself as the top,
with the script, libraries and constraints of ``make synth-layout``. The stock
OpenROAD flow then floorplans, places, builds the clock tree, routes and
extracts each unit from that netlist, and merges its GDS. ``make pnr`` runs
every unit and ``make pnr UNIT=dbl_tag`` runs one. One ``syn/config.mk``
holds the layout settings of all units, with the unit named by
``DESIGN_NAME``, and ``syn/dbl_top.sdc`` is the only constraint file.

A unit passes when every signal net is routed, the router leaves no DRC
violation, and no setup or hold slack is negative at either corner. Its
target fails otherwise, and also when a report, or a figure in one, is
missing.

7.1 Constraints
---------------

The constraints below apply at the ports of each unit as they do at the
ports of the slice.

==============================  ===================
Constraint                      Value
==============================  ===================
Clock period (``i_clk``)        2,500 ps (400 MHz)
Input delay, maximum            500 ps
Input delay, minimum            50 ps
Output delay, maximum           500 ps
Output delay, minimum           -20 ps
Input driver                    BUFx2_ASAP7_75t_R
Output load                     2 fF
==============================  ===================

A path that crosses a unit border is timed as two halves, each with the port
delays above. The whole path is timed only in the flat netlist of
``make synth-layout``.

The reset input is the one timing exception. It is cut from timing while the
SDC is read with ``PRE_PLACEMENT`` set, because the reset net has no buffer
tree before placement. Synthesis and the flow's floorplan and placement
stages read it so. Placement builds the reset tree, and
``syn/reset_timing.tcl`` takes the cut back before the clock tree is built,
so clock tree synthesis, routing and sign-off time the reset as data.

7.2 Settings
------------

The layout settings of ``syn/config.mk`` are given below, all as variables
of the stock flow.

=========================  ====================  ==============================
Variable                   Value                 Use
=========================  ====================  ==============================
``CORNERS``                WC BC                 Slow (SS, 0.63 V, 100 C) and
                                                 fast (FF, 0.77 V, 25 C)
                                                 corners, both repaired and
                                                 signed off
``CORNER``                 WC                    Corner of the single-corner
                                                 steps
``ADDITIONAL_LEFS``,       fakeram7 and          Macro views of the platform
``ADDITIONAL_LIBS``        fakeregfile views
``GDS_ALLOW_EMPTY``        ``fake.*``            The macros have no GDS
``MACRO_PLACE_HALO``       2 um, 2 um            Keep-out around each macro,
                                                 6 um beside the macros of
                                                 ``dbl_repl``
``CORE_UTILIZATION``       40 %                  Core size from cell area
``PLACE_DENSITY``          0.50                  Target density of placement
``HOLD_SLACK_MARGIN``      20 ps                 Hold repaired beyond the
                                                 requirement, to cover the
                                                 gap between estimated and
                                                 extracted wires
``SETUP_SLACK_MARGIN``     0 ps
``PRE_CTS_TCL``            ``reset_timing.tcl``  Reset timed from the clock
                                                 tree on (section 7.1)
``POST_FINAL_REPORT_TCL``  ``signoff.tcl``       Slack per corner and unrouted
                                                 nets into ``6_signoff.rpt``
=========================  ====================  ==============================

Every macro of the platform has all its pins on M4 along one side edge. With
a halo of 2 um on all sides, the macro placer set the pin edges of two
``fakeregfile_128x64`` macros 4 to 5 um apart in ``dbl_repl`` and
``dbl_data``, and the router left 636 and 638 violations, nearly all on M4 in
those channels. A 6 um side halo brought ``dbl_repl`` to 307 violations, and
it is kept for that unit. In ``dbl_data`` it left 3,032 violations after
three rounds of the router, and that run was stopped.

7.3 Results
-----------

The table below gives the figures of each unit from its last run of
``make pnr``. It is written by ``syn/report.py`` (``make pnr-report``) from
the reports of those runs. Cells are those of the unit's synthesized
netlist. Area and utilization are those of the placed cells and macros in
the core. Slacks are in ps after extraction, the TNS columns sum the
negative setup slack of each corner, and Hold is the worst hold slack of
both corners. DRC counts the violations that the router left, and Unrouted
the signal nets that have no wire.

These layouts were run on the RTL before the miss entries, the admission
and turn changes, the key schedule and the split of ``dbl_tag`` and
``dbl_repl``. Every unit has changed since, and none has been laid out again
on this release's RTL.

``dbl_data`` has no row, because its run with a 2 um halo stopped at
extraction on the shorts that the router left, so it wrote no sign-off
report. The table was written by the script for the other six units, and
``make pnr-report`` fails until ``dbl_data`` has a report.

.. pnr-table-start

===============  ======  ==========  =========  ========  ======  ========  ======  ====  ===  ========  ======
Unit             Cells   Area (um2)  Util. (%)  Setup WC  TNS WC  Setup BC  TNS BC  Hold  DRC  Unrouted  Result
===============  ======  ==========  =========  ========  ======  ========  ======  ====  ===  ========  ======
``dbl_ingress``  49,526  10,008      45.3       25.6      0.0     1077.0    0.0     37.3  0    0         met
``dbl_idx``      5,592   849         43.6       755.7     0.0     1400.8    0.0     28.8  0    0         met
``dbl_tag``      37,832  14,160      42.7       77.1      0.0     834.9     0.0     29.4  0    0         met
``dbl_repl``     17,174  4,965       49.5       192.7     0.0     882.3     0.0     26.0  307  0         missed
``dbl_mshr``     75,655  11,411      45.3       253.4     0.0     923.8     0.0     34.7  0    0         met
``dbl_csr``      12,011  1,786       46.6       855.4     0.0     1365.3    0.0     37.7  0    0         met
===============  ======  ==========  =========  ========  ======  ========  ======  ====  ===  ========  ======

.. pnr-table-end

The runs of this table were made on the RTL before the registered tracker
reserve of section 5.

``dbl_repl`` and ``dbl_data`` miss sign-off on router DRC alone. Every
violation lies at the pin edge of a ``fakeregfile_128x64`` macro, between
the wire into a pin and the end of a supply rail of the macro, which stops
0.024 um from the pin column (``fakeregfile_64x64`` leaves 0.072 um and
routes clean). In both runs of ``dbl_repl`` the macros with violations were
exactly those whose pin column is crossed by an M5 track (x offset 0.012 um,
pitch 0.048 um), where the router drops a via into the pin. A macro placed
with its pins between two M5 tracks routed clean. The fix is to place these
macros on that grid, or to take an abstract with the rails pulled back from
the pins, and it is not yet made.

7.4 Outputs
-----------

The files below are left in ``build/pnr/NAME`` for each unit. The copies in
``signoff/`` are replaced only by a run of the unit that passes.

=======================================  ======================================
File                                     Contents
=======================================  ======================================
``syn/NAME.v``                           Synthesized netlist of the last run
``results/asap7/NAME/base/6_final.v``    Routed netlist of the last run, the
                                         flow's output (also ``.def``,
                                         ``.odb``, ``.sdc``, ``.spef``,
                                         ``.gds``)
``reports/asap7/NAME/base/``             Flow reports, with ``6_signoff.rpt``
                                         and ``5_route_drc.rpt``
``signoff/NAME.synth.v``                 Synthesized netlist of the last pass
``signoff/NAME.routed.v``                Routed netlist of the last pass (also
                                         ``.def``, ``.sdc``, ``.spef``)
=======================================  ======================================

8. Equivalence and Gate-Level Simulation
========================================

The 128 KB build was proved equal to its RTL after synthesis, and five
routed units (``dbl_idx``, ``dbl_tag``, ``dbl_ingress``, ``dbl_mshr`` and
``dbl_csr``) were proved equal to the RTL of each unit. The synthesized
netlist also ran one top-level test from unknown register values with the
ASAP7 cell models. These runs are outside CI, and ``tools/README.rst`` gives
the tool behind each step. Like the layouts of section 7, they were run on
the RTL before the miss entries, the admission and turn changes, the key
schedule and the split of ``dbl_tag`` and ``dbl_repl``. On this release's
RTL, ``make gls`` was repeated and passes (section 8.4), and
``make eqcheck-slice`` ended without an answer after 949 s (exit 2): the
checker found no partner in the netlist for 659 registers of the RTL and
compared 16 points only in part. Its cause was not found.

8.1 Macro Models
----------------

The PDK has no simulation views of its RAM macros, so ``dv/macros`` holds
models written from the pins and read arcs of their Liberty views. A write
takes effect at the rising clock edge. Read data leaves the macro 218 ps
after the rising edge of a read, as the views give it, and is unknown after
any cycle that is not a read, because the views state no hold of the output.
A read of the address that the same edge writes (fakeregfile) returns an
unknown word, and an unknown enable or address loses every word that the
write could reach. The write mask of the fakeregfile macros is modelled,
although the wrapper holds it high.

The table below gives the macros that the three builds use and where.

===================  ===========  ===========  ===============================
Macro                Words        Bits         Arrays (build)
===================  ===========  ===========  ===============================
fakeram7_256x256     256          256          Data banks (full, 128 KB)
fakeram7_2048x39     2,048        39           Tag ways (full)
fakeram7_128x64      128          64           Tag ways (128 KB)
fakeregfile_128x64   128          64           Metadata banks, domain counts,
                                               response buffer (all)
fakeregfile_64x64    64           64           Request pool (full, 128 KB),
                                               response buffer (formal)
fakeregfile_32x46    32           46           Hold and write-back buffers
                                               (full, 128 KB)
===================  ===========  ===========  ===============================

A file list that defines ``SYNTHESIS`` puts the RAM wrappers on their macro
path in simulation. The wrapper tests use it, as does the top-level build
``layout_macro`` (``dv/macros/dbl_layout_macro.f``). The define also leaves
out the assertions of the RTL in that build, and the layout build keeps them.

8.2 Wrapper Tests
-----------------

The testbenches ``dv/unit/ram_sp`` and ``dv/unit/ram_2p`` run every size of
wrapper that the three builds instantiate, on the macro path. Each size
writes every word, runs 4,000 cycles of random traffic that favours the two
ends and recently written words, and then reads every word. The reference
checks each read word in every cycle until the next read, so the read hold
of the wrapper is checked as well. The table below gives the sizes and the
storage that synthesis builds for each.

=========  ===========  =========  ===================================  =========================
Wrapper    Size         Bits       Storage                              Build
=========  ===========  =========  ===================================  =========================
Single     8,192 x 256  2,097,152  32 x 1 fakeram7_256x256              full
Single     2,048 x 66   135,168    1 x 2 fakeram7_2048x39               full
Single     512 x 256    131,072    2 x 1 fakeram7_256x256               128 KB
Single     128 x 62     7,936      1 x 1 fakeram7_128x64                128 KB
Single     4 x 256      1,024      flops                                formal
Single     4 x 55       220        flops                                formal
1R1W       2,048 x 72   147,456    16 x 2 fakeregfile_128x64            full
1R1W       96 x 529     50,784     1 x 9 fakeregfile_128x64             full, 128 KB
1R1W       40 x 526     21,040     1 x 9 fakeregfile_64x64              formal
1R1W       64 x 288     18,432     1 x 5 fakeregfile_64x64              full, 128 KB
1R1W       32 x 288     9,216      1 x 7 fakeregfile_32x46              full, 128 KB
1R1W       32 x 257     8,224      1 x 6 fakeregfile_32x46              full, 128 KB
1R1W       256 x 32     8,192      2 x 1 fakeregfile_128x64             all
1R1W       128 x 56     7,168      1 x 1 fakeregfile_128x64             128 KB
1R1W       8 x 288      2,304      flops                                formal
1R1W       4 x 288      1,152      flops                                formal
1R1W       4 x 257      1,028      flops                                formal
1R1W       1 x 28       28         flops                                formal
=========  ===========  =========  ===================================  =========================

Both testbenches pass in both simulators (``make test``, seed 1). In the
second simulator the single-port testbench checked 34,891 read words and the
other 50,713. The tests failed on a wrapper changed to pass the macro output
without its read hold, and on a macro model changed to invert its read data.

The views leave the word undefined when one edge reads and writes the same
address of a fakeregfile macro, while the flop array returns the old word.
The one-read one-write wrapper therefore promised a behaviour on the macro
path that the macros do not give. No array of the slice was seen to rely on
it, and the wrapper now asserts that an array of more than 4,096 bits is
never read and written at one address in one cycle (``a_no_collision``).
Eight top-level tests of all three builds passed with the assertion on
(``random_concurrent``, ``random_all_features``, ``backpressure`` and
``evict_dirty`` at 128 KB, three of these at formal size and
``random_concurrent`` at full size). Flop arrays keep the old-word read, and
the testbench checks it there.

The top-level test ``random_all_features`` (seed 5) runs in ``make test`` on
the ``layout_macro`` build, and ``backpressure`` (seed 4) also passed there.
With seeds 5 and 7 the test gave the same figures on the macro path as on the
flop arrays, as expected of a wrapper that keeps the flop timing. Seed 7
fails in both builds because its first phase makes no relocation attempt,
which is a matter of the stimulus, and it is in no test list.

8.3 Equivalence
---------------

A proof passes only when the equivalence checker exits with 0. Registers are
compared free (not one to one), from any power-up state of the netlist that
the RTL can also take, and every macro is a black box compared at its pins.

The slice proof takes the netlist of a second synthesis run of the 128 KB
build with the same script and settings, which also writes the inner stages
of synthesis as hints for the proof. That netlist was byte for byte the one
of ``make synth-layout``. Each routed unit is proved in two steps. The unit
is synthesized again as the top, as its layout run did, with the stages, and
the netlist must be byte for byte the one that layout started from. The RTL
is proved against that netlist with the stages as hints, and that netlist
against the routed one. A direct proof of the routed ``dbl_ingress`` against
its RTL without hints was still open after 30 minutes and was stopped.

The table below gives the proofs that were run by ``make eqcheck-slice`` and
``make eqcheck-units``, at two threads on a heavily shared machine, with
their wall time. ``dbl_repl`` and ``dbl_data`` had no routed netlist, because their
layouts had not passed, so their proofs failed for want of input.

.. list-table::
   :header-rows: 1
   :widths: 20 44 12 24

   * - Proof
     - Netlist
     - Exit
     - Wall time
   * - 128 KB slice
     - Synthesized, 241,236 cells, 78 macros
     - 0
     - 122 s (4 min with the synthesis)
   * - ``dbl_idx``
     - Unit synthesis, then routed
     - 0, 0
     - 8 s, 3 s
   * - ``dbl_tag``
     - Unit synthesis, then routed
     - 0, 0
     - 28 s, 5 s
   * - ``dbl_ingress``
     - Unit synthesis, then routed
     - 0, 0
     - 49 s, 22 s
   * - ``dbl_mshr``
     - Unit synthesis, then routed
     - 0, 0
     - 2,954 s, 28 s
   * - ``dbl_csr``
     - Unit synthesis, then routed
     - 0, 0
     - 22 s, 8 s
   * - ``dbl_repl``, ``dbl_data``
     - no routed netlist
     - not run
     - 

The proof of ``dbl_mshr`` against its RTL used 82% of its 3,600 s budget
while the machine carried several times its core count in load, and an
earlier proof of ``dbl_ingress`` took 674 s and one of the slice 320 s under
the same load, so the times vary widely.

``make eqcheck`` runs both the slice proof (``make eqcheck-slice``) and the
unit proofs (``make eqcheck-units``), and fails when any of them fails or
cannot run.

8.4 Gate-Level Test
-------------------

``make gls`` runs ``backpressure`` (seed 3) on the synthesized 128 KB netlist
with the ASAP7 cell models, timing checks off, and the macro models of
section 8.1. It is the test of the list that mixes reads, writes, misses and
evictions with a memory latency of 60 cycles, jitter and reordered
responses, AXI4 handshakes held off in 70% of cycles and the response port
ready in 30%. Every register starts unknown, and
the testbench fails the run on an unknown value of any control output from
the first edge with reset released. The control outputs are ``o_req_ready``,
``o_rsp_valid``, ``o_axi_awvalid``, ``o_axi_wvalid``, ``o_axi_bready``,
``o_axi_arvalid``, ``o_axi_rready``, ``o_apb_pready``, ``o_apb_pslverr`` and
``o_irq``.

The table below gives the result of the run on this release's RTL.

=================================  ========================================
Figure                             Result
=================================  ========================================
Exit status                        0, test passed
Cycles                             10,355
Responses checked                  1,834
Cycles with an unknown control     1 in reset, 0 after its release
Wall time                          29 s (after synthesis)
=================================  ========================================

The netlist has no internal names of the RTL, so the testbench built with
``DBL_NETLIST`` leaves out the tracker and statistics monitors and adds the
check of known control outputs (``dv/gls/dbl_gls_check.sv``). The checks of the responses, the memory and the final
flush are the same.
