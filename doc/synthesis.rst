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

Two builds were synthesized, and the figures of sections 2 to 4 and of the
first rows of section 6 come from one run of each on RTL ``d3918b8`` (the
last commit that changed ``rtl/``):

- the full-size slice, by ``make synth`` from ``rtl/dbl_full.f``
- the 128 KB slice, by ``make synth-layout`` from ``rtl/dbl_layout.f``

The 128 KB build is also laid out unit by unit (section 7). Cells are
counted by the unit instance that holds them. The row ``top`` holds the glue
of ``dbl_top`` and the logic that synthesis merged across unit borders. Slack
is in ps, and a path is named by its start and end registers.

2. Full-Size Slice
==================

The full-size build has 381,151 cells and 466 macros. Its worst slack is
+9.1 ps, in ``u_mshr``, and no path misses the clock. The worst path starts
at the read entry of ``dbl_mshr`` (``u_mshr.r_ent_r``), passes through the
read-beat ready of ``dbl_data``, which synthesis merged into the top, and
ends in the quota flags of the read issue
(``u_mshr.u_ent.u_read.quota_above_r``). The table below gives the figures
of each unit from ``make synth``.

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
     - 67,010
     - 8,674
     - 10 fakeregfile_64x64
     - 156
     - ``u_ingress.u_queue.succ_valid_r[20]``
   * - ``u_idx``
     - 5,317
     - 1,073
     - none
     - 291
     - ``u_idx.g_skew[1].u_perm.stage1_r[35]``
   * - ``u_tag``
     - 60,266
     - 3,292
     - 48 fakeram7_2048x39
     - 165
     - ``u_tag.u_ram.g_skew[0].g_way[3].u_ram.g_macro.u_hold.read_r``
   * - ``u_repl``
     - 19,730
     - 3,735
     - 130 fakeregfile_128x64
     - 75
     - ``u_repl.u_exec.pair_r[107]``
   * - ``u_mshr``
     - 110,152
     - 12,784
     - 7 fakeregfile_32x46
     - 9
     - ``u_mshr.u_ent.u_read.quota_above_r[3]``
   * - ``u_data``
     - 92,302
     - 10,503
     - 256 fakeram7_256x256, 9 fakeregfile_128x64, 6 fakeregfile_32x46
     - 254
     - ``u_data.g_bank[1].g_half[0].u_ram.g_macro.g_row[8].g_col[0].g_256x256.u_macro.ce_in``
   * - ``u_csr``
     - 10,829
     - 2,414
     - none
     - 614
     - ``u_csr.u_walk.rd_out_r[2]``
   * - ``top``
     - 15,545
     - 
     - 
     - 
     - 

3. 128 KB Slice
===============

The 128 KB build has 309,895 cells and 78 macros. Its worst slack is
+15.8 ps, in ``u_mshr``, and no path misses the clock. The worst path starts
at the decision register of ``dbl_tag`` (``u_tag.u_dec.dec_r``) and ends in
the phase registers of the miss entries (``u_mshr.u_ent.u_step.phase_r``).
The table below gives the figures of each unit from ``make synth-layout``.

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
     - 66,653
     - 8,674
     - 10 fakeregfile_64x64
     - 294
     - ``u_ingress.u_queue.succ_valid_r[42]``
   * - ``u_idx``
     - 5,226
     - 1,041
     - none
     - 209
     - ``u_idx.g_skew[0].u_perm.stage1_r[16]``
   * - ``u_tag``
     - 48,307
     - 2,956
     - 24 fakeram7_128x64
     - 320
     - ``u_tag.cmp_addr_r[23]``
   * - ``u_repl``
     - 14,227
     - 3,511
     - 6 fakeregfile_128x64
     - 383
     - ``u_repl.u_draw.gen_count_r[41]``
   * - ``u_mshr``
     - 108,652
     - 12,617
     - 7 fakeregfile_32x46
     - 16
     - ``u_mshr.u_ent.u_step.phase_r[2][0]``
   * - ``u_data``
     - 41,042
     - 10,191
     - 16 fakeram7_256x256, 9 fakeregfile_128x64, 6 fakeregfile_32x46
     - 332
     - ``u_data.fwd1_data_r[24]``
   * - ``u_csr``
     - 10,961
     - 2,410
     - none
     - 546
     - ``u_csr.u_walk.rd_out_r[2]``
   * - ``top``
     - 14,827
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
Stage 1, rounds 0 to 2 (``stage1_r``)  291             209
Stage 2, rounds 3 to 5 (``stage2_r``)  722             824
=====================================  ==============  =====================

Stage 1 starts at the conflict engine state of ``dbl_tag``
(``u_tag.u_conf.state_r``) and stage 2 at the tweak register of stage 1
(``tweak1_r``). Both stages meet the clock, stage 1 of the 128 KB build with
the least margin (209 ps).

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
   * - ``u_tag.cmp_set_r`` to ``u_tag.d_hit_r``
     - Each maintenance write word is compared once, and a way written in
       the cycle selects the results of that compare. Each way compares its
       own entry with the entries made busy by the decision (section 5.2).
     - -64.3, 283.8
     - 344.2, 617.3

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
at once). The slack after the change comes from the runs before the tag
compare change of section 5.2, reported to the ``held_r`` endpoints. The
worst path into ``held_r`` now starts at the entries' partition registers
(full) and at the registered quota (128 KB).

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

5.2 Tag Compare
---------------

The compare stage forwards the maintenance writes of the cycle into the RAM
words of its two sets. It used to select the written word into each way and
compare that word, so the set compare of the forwarding, the select of the
66-bit word, the address compare, the hit entry select and a compare of that
entry with the entries made busy by the decision lay in series before
``d_hit_r``. Each write word is now compared once with the request and the
pending list, each way compares its own RAM word, and a way written in the
cycle takes the 1-bit results of its last write. Each way also compares its
own entry with the two busy entries, so the hit is removed without the hit
entry select. ``a_match_select`` and ``a_hit_taken`` check the results
against a compare of the selected word. The read hit still takes 10 cycles
(``lat_hit``).

A first version formed the priority of the four writes as a chain. It took
``d_hit_r`` to +370.5 ps at full size, but the forward select then reached the
invalid counts late, and ``d_count_tie_r`` had +33.7 ps. The priority of each
write is now formed from the later writes in parallel. Before the merge of
the write-back reservation, the same compare gave +451.9 ps (full) and
+497.1 ps (128 KB) into ``d_hit_r``, and +282.8 ps and +169.3 ps into
``d_count_tie_r``.

The table below gives the worst slack into the decision registers loaded from
the compare (``tag_compare.rpt`` of each run). At full size the worst path
into ``d_hit_r`` now starts at ``d_first_r``. The closest paths through the
forwarding now end in the invalid counts, from ``cmp_set_r`` (full) and from
the maintenance write register of ``dbl_repl_exec`` (128 KB).

======================  ==============  =====================
Register                ``make synth``  ``make synth-layout``
======================  ==============  =====================
``d_hit_r``             344.2           617.3
``d_hit_fptr_r``        279.1           608.9
``d_hit_loc_r``         228.8           656.1
``d_first_loc_r``       269.2           651.6
``d_skew1_more_r``      211.5           244.9
``d_count_tie_r``       201.1           199.2
``d_conflict_r``        284.2           261.7
======================  ==============  =====================

6. Failing Paths
================

No path misses the clock in the runs of sections 2 and 3. The table below
lists the paths that missed it in earlier runs.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Path
     - Slack (full, 128 KB)
     - Cause and state
   * - ``u_idx.u_refresh.state_r`` to ``u_ingress.u_out.out_req_r`` and
       ``skid_req_r``
     - met, met
     - Missed by 128.4 ps at full size on RTL ``fef1121``, through the
       admission stop that ``dbl_idx`` decoded from the refresh state. Neither
       file had changed since RTL ``3eff2c6`` (+82.3 ps), so the path had
       moved with the synthesis of the rest. The stop is now a register
       loaded from the next state.
   * - ``u_ingress.u_queue.blocked_r`` to ``u_ingress.u_arb.room_r``
     - met, met
     - Missed by 96.4 ps at full size on RTL ``fef1121``, where synthesis
       had merged the select of three room differences into one subtractor
       with the grant on its carry chain. The room is now selected by an
       AND-OR, the grant is one masked reduction, and each head's blocked
       bit is registered.
   * - ``u_mshr.r_ent_r`` to ``u_mshr.u_ent.u_read.quota_below_r`` and
       ``quota_self_r``
     - met, met
     - Missed by 36.2 ps at full size on RTL ``fef1121``. The free forms of
       the quota now come from the tracker's partition alone.
   * - ``u_tag.u_dec.dec_r`` to ``u_mshr.u_ent.u_step.phase_r``
     - met, met
     - Missed by 13.7 ps at full size on RTL ``fef1121``. A waiting entry's
       read request no longer looks at the replay of the same cycle, which
       took the decision off the read pick.
   * - ``u_mshr.r_ent_r`` to ``u_mshr.u_ent.u_chain.cursor_r``
     - met, met
     - The read entry of ``dbl_mshr`` into the chain cursors of the miss
       entries. Missed by 17.2 ps at full size in the run after the merge of
       the write-back reservation. The worst endpoints of ``u_mshr`` were
       +35.7 ps and +38.0 ps on RTL ``3eff2c6``, in the tracker quota and
       the entries' phase registers.
   * - ``u_ingress.u_queue.blocked_r`` to ``u_ingress.u_out.out_req_r``
     - -160.0, met
     - Missed in the run of the tag compare change before the merge, whose
       ``dbl_ingress`` RTL was that of the run before it (+59.4 ps). The
       worst endpoint of ``u_ingress`` had +82.3 ps at full size on RTL
       ``3eff2c6``.
   * - ``u_mshr.r_ent_r`` to the chip enables of the ``u_data`` macros
     - -81.6, met
     - Missed in the same run, with ``dbl_mshr`` and ``dbl_data`` unchanged
       (+303.7 ps before). The worst endpoint of ``u_data`` had +251.9 ps at
       full size on RTL ``3eff2c6``.
   * - ``u_tag.cmp_set_r`` to ``u_tag.d_hit_r``
     - 344.2, 617.3
     - Missed by 64.3 ps at full size before the forwarded words were
       compared once (section 5.2).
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
       prefix search of log depth.
   * - ``u_ingress.u_credit.held_r`` to ``u_ingress.u_credit.quota_self_r``
     - met, met
     - Missed by 0.8 ps and 36 ps in earlier runs. The reserve sum is now
       registered (section 5).

The slack of the first four rows comes from the runs of sections 2 and 3,
that of the fifth from the runs on RTL ``3eff2c6``, that of the sixth to
eighth from the runs of the tag compare change, and that of the rest from the
runs of section 5.1, because the reports give only the ten worst endpoints of
each unit.

Synthesis trades spare time for area, so a path that is not changed can move
by 200 ps or more between runs of slightly different RTL, as the first, sixth
and seventh rows show. A second run of ``make synth`` on the same RTL gave
the same figures, so the moves come from the RTL and not from the run.

7. Layout
=========

The 128 KB build has about 300,000 cells, far past the 40,000 cells that the
layout flow takes as one block, so it is laid out unit by unit. Each of the
seven units is synthesized from ``rtl/dbl_layout.f`` with itself as the top,
with the script and libraries of ``make synth-layout`` and the constraints of
section 7.1. The stock OpenROAD flow then floorplans, places, builds the clock
tree, routes and extracts each unit from that netlist, and merges its GDS.
``make pnr`` runs
every unit and ``make pnr UNIT=dbl_tag`` runs one. One ``syn/config.mk``
holds the layout settings of all units, with the unit named by
``DESIGN_NAME``. ``syn/dbl_top.sdc`` holds the constraints of all builds and
reads the port budgets of the unit being laid out from ``syn/budgets``.

A unit passes when every signal net is routed, the router leaves no DRC
violation, and no setup or hold slack is negative at either corner. Its
target fails otherwise, and also when a report, or a figure in one, is
missing.

7.1 Constraints
---------------

The constraints below apply at the ports of the slice, and at the ports of
each unit that connect to them.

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

Every other port of a unit connects to another unit, directly or through the
glue gates of ``dbl_top``, and has a budget: the time after the clock edge at
which its signal crosses the border. The driving unit must deliver the signal
by its budget (output delay = period - budget), and the loading unit has the
rest of the period (input delay = budget). Both ends of a crossing read one
budget, or the loading end a later one, so when both halves meet their unit's
sign-off the whole path meets the period, up to what the top adds between the
units (below). Budgets are in ``syn/budgets/NAME.sdc``, one file per unit,
written by ``make budgets``, which also records the RTL commit they were
derived from. ``make pnr`` fails when that is not the RTL it lays out.

``make budgets`` synthesizes each unit alone without budgets, as layout would,
and the top with the units as black boxes. It then times the seven netlists
together at the slow corner, with an ideal clock and without wires, and with
a chain of four buffers on each unit pin (about 95 ps). They stand for the
port buffer that layout adds, the wire to the pin, and the gap between the
late and the early clock at the flop that the port delays count from, which
the layout's timing charges to each half (23 to 29 ps at WC in
``dbl_data``). For each crossing, ``syn/port_budgets.tcl`` takes the latest
arrival at the port and the required time there, and shares the slack of the
path between the two sides in proportion to their delays, each end of the
path counted 250 ps longer. A
feed-through of a unit (an input that reaches an output through logic alone)
therefore gets at least its own delay between its two budgets, and short
halves still get a share of the slack. The flat netlist of ``make
synth-layout`` is optimised across the unit borders and keeps no unit ports,
so the times at the ports cannot be read from it.

The table below gives the delays of a port between units.

==============================  ====================================
Constraint                      Value
==============================  ====================================
Input delay, maximum            Budget
Output delay, maximum           2,500 ps - budget
Input delay, minimum            20 ps
Output delay, minimum           -20 ps
Reference of the delays         Clock pin of the unit's first flop
                                by name (``-reference_pin``)
==============================  ====================================

A budgeted delay counts from the clock at one flop of the unit and not from
the clock port. Before the clock tree that clock is ideal.
Once the tree is built, the budgeted delays follow the unit's own latency at
each corner, as in a slice whose top tree brings the clock to the flops of all
units at the same time. The minimum delay of a crossing is 20 ps at both
ends: the driving unit must not change its output earlier than 20 ps after
its own clock, and the loading unit is given that much. Hold repair then pads
only the paths that are short against the unit's own tree, not every input of
a unit with a deep tree.

The unit sign-off therefore covers every path inside a unit, each half of
every path between units against its budget, and the paths from and to the
slice ports against the clock at the unit's port, at both corners with
extracted wires and the unit's own tree. It does not cover the top: the wires
and buffers between unit pins, the glue gates of ``dbl_top``, and the top
clock tree, with the skew between unit trees that it leaves and the insertion
delay that it adds to the paths of the slice ports. ``make pnr-assembly``
times the routed units together as a check of the budgets (section 7.5).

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

=========================  ======================  ==============================
Variable                   Value                   Use
=========================  ======================  ==============================
``CORNERS``                WC BC                   Slow (SS, 0.63 V, 100 C) and
                                                   fast (FF, 0.77 V, 25 C)
                                                   corners, both repaired and
                                                   signed off
``CORNER``                 WC                      Corner of the single-corner
                                                   steps
``ADDITIONAL_LEFS``,       fakeram7 and            Macro views of the platform
``ADDITIONAL_LIBS``        fakeregfile views
``GDS_ALLOW_EMPTY``        ``fake.*``              The macros have no GDS
``MACRO_PLACE_HALO``       2 um, 2 um              Keep-out around each macro,
                                                   6 um beside the macros of
                                                   ``dbl_repl`` and 10 um
                                                   beside those of
                                                   ``dbl_data``
``CORE_UTILIZATION``       40 %                    Core size from cell area
``PLACE_DENSITY``          0.50                    Target density of placement
``HOLD_SLACK_MARGIN``      20 ps                   Hold repaired beyond the
                                                   requirement, to cover the
                                                   gap between estimated and
                                                   extracted wires
``SETUP_SLACK_MARGIN``     0 ps                    Setup repaired to the
                                                   requirement, 50 ps beyond it
                                                   in ``dbl_repl``
``PRE_CTS_TCL``            ``reset_timing.tcl``    Reset timed from the clock
                                                   tree on (section 7.1)
``POST_CTS_TCL``           ``hold_repair.tcl``     Second hold repair of
                                                   ``dbl_data``, with up to 40 %
                                                   more cells as buffers
``POST_MACRO_PLACE_TCL``   ``macro_pin_grid.tcl``  Pin columns of the macros of
                                                   ``dbl_repl`` and ``dbl_data``
                                                   set midway between two M5
                                                   tracks
``POST_FINAL_REPORT_TCL``  ``signoff.tcl``         Slack per corner and unrouted
                                                   nets into ``6_signoff.rpt``
=========================  ======================  ==============================

Every macro of the platform has all its pins on M4 along one side edge. The
supply rails of ``fakeregfile_128x64`` end 0.024 um from its pin column
(``fakeregfile_64x64`` leaves 0.072 um). Where an M5 track (x offset
0.012 um, pitch 0.048 um) crosses the pin column, the router drops a via into
each pin, and the M4 enclosure of the via breaks the end-of-line spacing to
the rail ends. The macro placer sets the column at any offset from the
tracks. ``syn/macro_pin_grid.tcl`` therefore moves each macro of
``dbl_repl`` and ``dbl_data`` along x by at most 0.024 um after macro
placement, so that its pin column lies midway between two M5 tracks. The
other units route clean without it and do not use it.

The table below gives the layout runs of the two units with these macros.

============  ===========  ==============  =================  ==========
Unit          RTL          Halo (x, y)     Pin columns        Violations
============  ===========  ==============  =================  ==========
``dbl_repl``  earlier      2 um, 2 um      as placed          636
``dbl_repl``  earlier      6 um, 2 um      as placed          307
``dbl_repl``  ``92edb31``  6 um, 2 um      as placed          880
``dbl_repl``  ``92edb31``  6 um, 2 um      between M5 tracks  0
``dbl_data``  earlier      2 um, 2 um      as placed          638
``dbl_data``  earlier      6 um, 2 um      as placed          3,032
``dbl_data``  ``92edb31``  2 um, 2 um      as placed          638
``dbl_data``  ``92edb31``  2 um, 2 um      between M5 tracks  0
``dbl_data``  ``ffb1dfa``  2 um, 2 um      between M5 tracks  27
``dbl_data``  ``3eff2c6``  6 um, 2 um      between M5 tracks  0
``dbl_data``  ``fef1121``  6 um, 2 um      between M5 tracks  3
``dbl_data``  ``fef1121``  8 um, 2 um      between M5 tracks  0
``dbl_data``  ``3c24c82``  8 um, 2 um      between M5 tracks  6
``dbl_data``  ``3c24c82``  10 um, 2 um     between M5 tracks  0
============  ===========  ==============  =================  ==========

The run of ``dbl_data`` with the 6 um halo was stopped after three rounds of
the router. In the runs of ``92edb31`` without the move, both units
stopped at extraction on the shorts that the router left. In ``dbl_repl``,
870 of the 880 violations were on M4 at the pin columns of the three macros
whose column an M5 track crossed (``u_count.u_dom_count`` row 0 and
``u_meta`` banks 0 and 2, with 266, 303 and 302), and 9 at a fourth
(``u_meta`` bank 3). The two macros whose columns lay between tracks had
none. In ``dbl_data``, 615 of the 638 violations sat at the pin column that
columns 3 and 7 of the response buffer (``u_rsp.u_buf``) share at
x = 349.3 um, 2.3 um from the back of its column 0, and 16 in one spot
between macro corners near (291, 190) um. With the move, the runs of
``dbl_repl`` left no violation. On the release RTL ``dbl_data`` kept 27 on
M4, at the pin column of ``u_rsp.u_buf`` column 7 near x = 42.3 um, which the
6 um halo cleared. With the port budgets, on RTL ``fef1121``, it kept 3
with the 6 um halo, on M4 beside one pin of ``u_rsp.u_buf`` column 2 at
x = 177.2 um, where the wire to the pin came within the spacing of the
macro's VDD rail end, and the 8 um halo cleared them. On RTL ``3c24c82`` the
8 um halo left 6 at one pin each of columns 6 and 7 (y = 234 um), which the
router reported as hemmed in by supply wires, and the 10 um halo cleared
them.

Most of the hold repair falls on paths from the slice's input ports, whose
minimum delay of 50 ps counts from the clock at the unit's port while the
unit's tree reaches its registers several hundred ps later, and on inputs
whose registers the tree builder has clocked later than the unit's reference
flop. The ports between units count their minimum delay from the reference
flop, so their paths are padded only for that difference. The table below
compares the layout of ``dbl_tag`` on RTL ``3eff2c6`` under the port budgets
(as derived then, with two buffers on each pin) and under the slice's port
delays on every port, as the layouts were made before the budgets
(``PORT_BUDGETS=0``).

==================================  ==============  ==================
Figure                              Budgets         Slice delays
==================================  ==============  ==================
Hold buffers                        1,278           8,495
Area of cells and macros (um2)      14,887          15,537
Setup slack WC, BC (ps)             96.2, 185.2     295.0, 936.0
Hold slack (ps)                     22.5            36.6
==================================  ==============  ==================

The setup slack is smaller under the budgets because each half of a path
between units now has its share of the period and no longer 2,000 ps. The
budgets are fixed times at both corners, so at BC the setup slack of the
ports' paths grows far less than that of the paths inside a unit.

The hold repair of the flow stops at its default buffer
count. Before the budgets, on RTL ``5a1fac3``, ``dbl_data`` reached that count in both of
its repair passes and was left with a hold slack of -312.4 ps at WC and
-175.3 ps at BC (TNS -51,301 ps and -17,780 ps), on paths such as
``i_trk_cmd`` to ``u_cmdq.mem_r``. ``syn/hold_repair.tcl`` therefore repairs
the hold of ``dbl_data`` once more after the clock tree, with a budget of
40 % of the cells, and ``dbl_data`` then met hold. The hold buffers also sit
on the setup paths from the same ports. On the same RTL, ``dbl_repl``
missed setup by 10.9 ps at WC from ``i_part_bitmap`` to the draw counts
(``u_draw.count_r``), through hold buffers of that input. It met setup with
192.8 ps to spare on RTL ``1be8ff8``, with no change of settings. On the
release RTL, whose install engine reads the victim tag earlier, it missed
setup by 4.8 ps at WC after routing with a setup margin of 0 ps, and met it
with 51.4 ps to spare with the 50 ps margin of the table above.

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

RTL gives the last commit that changed ``rtl/`` when the unit was
synthesized for its run, which ``make pnr`` records in
``build/pnr/NAME/rtl_commit``. A run from RTL with local changes is marked
``-dirty`` there. Every unit of the table meets sign-off, with the budgets
of section 7.1 derived from the same RTL. The wall times of the runs, at
three threads each with two units at a time on a shared machine, were 38 s
(``dbl_idx``) to 277 s (``dbl_mshr``), each with its synthesis.

.. pnr-table-start

===============  ===========  =======  ==========  =========  ========  ======  ========  ======  ====  ===  ========  ======
Unit             RTL          Cells    Area (um2)  Util. (%)  Setup WC  TNS WC  Setup BC  TNS BC  Hold  DRC  Unrouted  Result
===============  ===========  =======  ==========  =========  ========  ======  ========  ======  ====  ===  ========  ======
``dbl_ingress``  ``d3918b8``  68,309   12,143      44.1       155.4     0.0     278.6     0.0     24.2  0    0         met
``dbl_idx``      ``d3918b8``  6,110    896         42.4       213.5     0.0     281.4     0.0     22.6  0    0         met
``dbl_tag``      ``d3918b8``  50,856   14,835      40.6       159.3     0.0     232.5     0.0     22.7  0    0         met
``dbl_repl``     ``d3918b8``  18,390   4,385       42.3       144.8     0.0     232.8     0.0     22.5  0    0         met
``dbl_mshr``     ``d3918b8``  110,991  15,852      44.1       69.7      0.0     259.3     0.0     26.7  0    0         met
``dbl_data``     ``d3918b8``  45,692   56,575      41.8       101.2     0.0     171.2     0.0     20.4  0    0         met
``dbl_csr``      ``d3918b8``  11,831   1,731       45.1       139.8     0.0     224.7     0.0     21.1  0    0         met
===============  ===========  =======  ==========  =========  ========  ======  ========  ======  ====  ===  ========  ======

.. pnr-table-end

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
``rtl_commit``, ``signoff/rtl_commit``   RTL commit of the last run and of the
                                         last pass
=======================================  ======================================

``make budgets`` leaves the arrival, required time, slack and budget of each
crossing pin in ``build/budgets/budgets.rpt``, and ``make pnr-assembly`` its
logs in ``build/assembly``.

7.5 Assembled Timing
--------------------

``make pnr-assembly`` times the seven routed units together, once at each
corner, as a check of the budgets. Each unit is its routed netlist with the
wires extracted by its layout run, as kept in ``build/pnr/NAME/signoff``,
under the top netlist of ``make budgets``. The clock of each unit starts at
the root of its tree, with a source latency that brings the flop its budgets
count from to the latest such flop of all units, as a top tree that balances
the units would. The paths from and to the slice ports are left out, because
they would move with that insertion delay, and they are signed off in the
units. The target fails on negative setup or hold slack at the cells that a
unit input driven by another unit reaches, and it also gives the worst slack
of all paths between registers.

The run leaves out the wires and buffers of the top between unit pins (the
glue gates of ``dbl_top`` are timed without wires), the skew that a real top
tree would leave between the units, and the paths from and to the slice
ports.

The table below gives the figures of ``make pnr-assembly`` on the layouts of
section 7.3 (``build/assembly/WC.log`` and ``BC.log``). The worst path
between units at WC is the loop that starts at the read entry of
``dbl_mshr`` (``u_mshr.r_ent_r``), goes over ``i_rbeat`` into ``dbl_data``
and comes back through its read-beat ready into the AXI4 read register of
``dbl_mshr`` (``u_mshr.r_err_r``). The worst path between registers at WC
lies inside ``dbl_mshr`` and ends in the write-back order
(``u_mshr.u_wbb.u_order.mem_r``). The balancing latencies range from 0 ps
(``dbl_data``) to 420 ps (``dbl_idx``) at WC.

==============================================  ===========  ===========
Figure                                          WC           BC
==============================================  ===========  ===========
Worst setup slack behind inputs from units      446.9 ps     1,491.4 ps
Worst hold slack behind inputs from units       131.1 ps     59.8 ps
Worst setup slack between registers             347.0 ps     1,482.2 ps
Worst hold slack between registers              36.4 ps      26.8 ps
Tree latency at the reference flops             84 to 503    50 to 289
                                                ps           ps
Wall time                                       27 s         27 s
==============================================  ===========  ===========

8. Equivalence and Gate-Level Simulation
========================================

The synthesized 128 KB build and the seven routed units were proved equal to
their RTL, and the synthesized netlist ran one top-level test from unknown
register values with the ASAP7 cell models. The last runs were made on RTL
d3918b8. The RTL is named here by the last commit that changed ``rtl/``. These runs are outside CI, and
``tools/README.rst`` gives the tool behind each step. Sections 8.3 and 8.4
give the results.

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

Where the RTL reads an unknown value, the netlist may give any value in its
place (an x of the RTL is a don't care). The RTL of the 128 KB build reads x
in two kinds of place: the default of case selections that have none, and the
reads indexed by a miss-entry number in ``dbl_mshr``. With 40 miss entries a
6-bit index can pass the end of an entry array, and the RTL reads x there.
There are 18 such reads, in ``dbl_mshr_ent``, ``dbl_mshr_chain`` and
``dbl_mshr_retire``. Every index that reaches them
stays below 40 by construction or by the assertion ``a_ent_range`` of
``dbl_mshr``, so the value read past the end is never used. Note that the
proof would not find a fault that let such an index pass 39. That is left to
the assertion.

The slice proof takes the netlist of a second synthesis run of the 128 KB
build with the same script and settings, which also writes the inner stages
of synthesis as hints for the proof. The netlist does not change with the
stages. Each routed unit is proved in two steps. The unit is synthesized
again as the top, as its layout run did, with the stages, and the netlist
must be byte for byte the one that layout started from. The RTL is proved
against that netlist with the stages as hints, and that netlist against the
routed one.

The table below gives the proofs run by ``make eqcheck-slice`` and
``make eqcheck-unit-NAME`` on a shared machine, with their wall time. The
proofs of RTL d3918b8 ran at four threads and the others at two. Each unit
row gives the RTL against the unit synthesis first and the unit synthesis
against the routed netlist second. The cell counts of the units are those of
the unit synthesis.

===============  =======  ========================  ====  ===========
Proof            RTL      Netlist                   Exit  Wall time
===============  =======  ========================  ====  ===========
128 KB slice     92edb31  295,531 cells, 78 macros  0     227 s
128 KB slice     7a02ce7  298,521 cells, 78 macros  0     261 s
128 KB slice     1be8ff8  303,115 cells, 78 macros  0     326 s
128 KB slice     3eff2c6  302,359 cells, 78 macros  0     157 s
``dbl_idx``      3eff2c6  5,635 cells               0, 0  2 s, 1 s
``dbl_csr``      3eff2c6  12,037 cells              0, 0  8 s, 1 s
``dbl_tag``      3eff2c6  50,619 cells, 24 macros   0, 0  15 s, 3 s
``dbl_ingress``  3eff2c6  62,378 cells, 10 macros   0, 0  29 s, 5 s
``dbl_repl``     3eff2c6  18,385 cells, 6 macros    0, 0  7 s, 1 s
``dbl_data``     3eff2c6  44,702 cells, 31 macros   0, 0  15 s, 3 s
``dbl_mshr``     3eff2c6  110,136 cells, 7 macros   0, 0  43 s, 8 s
128 KB slice     3c24c82  309,130 cells, 78 macros  0     210 s
``dbl_idx``      3c24c82  6,104 cells               0, 0  5 s, 1 s
``dbl_csr``      3c24c82  11,760 cells              0, 0  13 s, 2 s
``dbl_tag``      3c24c82  50,812 cells, 24 macros   0, 0  22 s, 3 s
``dbl_ingress``  3c24c82  68,198 cells, 10 macros   0, 0  51 s, 13 s
``dbl_repl``     3c24c82  18,381 cells, 6 macros    0, 0  12 s, 6 s
``dbl_data``     3c24c82  45,418 cells, 31 macros   0, 0  26 s, 4 s
``dbl_mshr``     3c24c82  110,339 cells, 7 macros   0, 0  63 s, 15 s
128 KB slice     d3918b8  309,895 cells, 78 macros  0     88 s
``dbl_idx``      d3918b8  6,110 cells               0, 0  1 s, 1 s
``dbl_csr``      d3918b8  11,831 cells              0, 0  4 s, 1 s
``dbl_tag``      d3918b8  50,856 cells, 24 macros   0, 0  7 s, 2 s
``dbl_ingress``  d3918b8  68,309 cells, 10 macros   0, 0  19 s, 4 s
``dbl_repl``     d3918b8  18,390 cells, 6 macros    0, 0  4 s, 1 s
``dbl_data``     d3918b8  45,692 cells, 31 macros   0, 0  8 s, 1 s
``dbl_mshr``     d3918b8  110,991 cells, 7 macros   0, 0  23 s, 5 s
===============  =======  ========================  ====  ===========

The unit proofs of RTL d3918b8 take the layouts of section 7.3, made with
the port budgets of that RTL, and the synthesis of each unit gave the netlist
of its layout byte for byte, as the first step requires. The slice netlist of
RTL d3918b8 is byte for byte that of ``make synth-layout``. On RTL d3918b8
the seven unit runs took 125 s in all with their syntheses, and the slice run
162 s with its synthesis. The unit proofs of RTL 3c24c82 took the layouts of
that RTL under its own port budgets. Those of RTL 3eff2c6 took the layouts
made before the port budgets, where ``dbl_ingress``, ``dbl_idx``, ``dbl_tag``
and ``dbl_csr`` were laid out from RTL ffb1dfa. All seven units also passed
both steps on RTL 92edb31, 7a02ce7 and 1be8ff8 with the layouts of those
RTLs, and on RTL 3eff2c6 with its layouts under the port budgets.

Before the don't-care rule, the slice proof on RTL 92edb31 ended without an
answer after 949 s (exit 2), with 659 register bits of the RTL reported
without a partner in the netlist. Those bits are not the cause. They are the
bits that synthesis removed as constant or unread (620, most of them in
``u_repl``) or merged with an equal bit (62), and the stage files name each
of them. The netlist of the RTL before the miss entries had 600 register bits
fewer than its reference, and that proof passed. The stage files also matched
the netlist. What the miss-entry change brought in is the x of the reads past
the end of the entry arrays. The proof then asked the netlist to agree with every value
of such an x. From a power-up state with an index past the end, the netlist
gives one value where the RTL allows any, so the steps from the RTL to the
netlist could not be closed. With the x taken as a don't care, the same
netlist and stage files passed in 309 s. A second try that kept the x
strict and proved from reset (``i_rst_n`` low for one cycle) was ended by a
termination signal from outside the run after 1,141 s, and gave no verdict.
The same try on RTL 7a02ce7 had no verdict after 1,632 s and was stopped to
free the machine for the runs on RTL 1be8ff8.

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

The table below gives the result of the run on RTL d3918b8. The runs on RTL
92edb31, 7a02ce7, 1be8ff8, 3eff2c6 and 3c24c82 also passed, with 10,355 to
10,425 cycles and the same number of responses.

=================================  ========================================
Figure                             Result
=================================  ========================================
Exit status                        0, test passed
Cycles                             10,399
Responses checked                  1,834
Cycles with an unknown control     1 in reset, 0 after its release
Wall time                          8 s (after synthesis)
=================================  ========================================

The netlist has no internal names of the RTL, so the testbench built with
``DBL_NETLIST`` leaves out the tracker and statistics monitors and adds the
check of known control outputs (``dv/gls/dbl_gls_check.sv``). The checks of the responses, the memory and the final
flush are the same.
