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
trees for every net with more than twelve loads, so each slack below is the
static timing of the synthesized netlist with estimated wires and an ideal
clock. The reset input is not timed before placement.

Two builds were synthesized, and the figures of sections 2 to 4 and 6 come
from one run of each on the current RTL:

- the full-size slice, by ``make synth`` from ``rtl/dbl_full.f``
- the 128 KB slice, by ``make synth-layout`` from ``rtl/dbl_layout.f``

Cells are counted by the unit instance that holds them. The row ``top`` holds
the glue of ``dbl_top`` and the logic that synthesis merged across unit
borders. Slack is in ps, and a path is named by its start and end registers.

2. Full-Size Slice
==================

The full-size build has 263,831 cells and 464 macros. Its worst slack is
-242 ps. The table below gives the figures of each unit from
``make synth``.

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
     - 44,883
     - 7,632
     - 10 fakeregfile_64x64
     - 67
     - ``u_ingress.out_req_r[69]``
   * - ``u_idx``
     - 4,172
     - 761
     - none
     - 417
     - ``u_idx.skid_valid_r``
   * - ``u_tag``
     - 6,987
     - 2,300
     - 48 fakeram7_2048x39
     - -20
     - ``u_tag.pend_q[0][6]``
   * - ``u_repl``
     - 9,955
     - 1,783
     - 128 fakeram7_256x32
     - 397
     - ``u_repl.u_draw.gen_fill_r[2]``
   * - ``u_mshr``
     - 71,334
     - 8,402
     - 7 fakeregfile_32x46
     - -242
     - ``u_mshr.u_trk.phase_r[24][1]``
   * - ``u_data``
     - 93,974
     - 10,950
     - 256 fakeram7_256x256, 9 fakeregfile_128x64, 6 fakeregfile_32x46
     - 586
     - ``u_data.g_bank[0].g_half[1].u_ram.g_macro.g_row[6].g_col[0].g_256x256.u_macro.addr_in[5]``
   * - ``u_csr``
     - 9,121
     - 1,991
     - none
     - 764
     - ``u_csr.min_sum_r[7]``
   * - ``top``
     - 23,405
     - 
     - 
     - 
     - 

3. 128 KB Slice
===============

The 128 KB build has 325,739 cells and 72 macros. Its worst slack is
-139 ps. The table below gives the figures of each unit from
``make synth-layout``.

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
     - 44,991
     - 7,632
     - 10 fakeregfile_64x64
     - 144
     - ``u_ingress.quota_self_r[13]``
   * - ``u_idx``
     - 4,018
     - 745
     - none
     - 486
     - ``u_idx.skid_valid_r``
   * - ``u_tag``
     - 6,227
     - 2,112
     - 24 fakeram7_128x64
     - 115
     - ``u_tag.pend_q[5][11]``
   * - ``u_repl``
     - 128,758
     - 30,213
     - none
     - 205
     - ``u_repl.u_draw.gen_count_r[41]``
   * - ``u_mshr``
     - 69,951
     - 8,266
     - 7 fakeregfile_32x46
     - -139
     - ``u_mshr.u_trk.hold_r[19]``
   * - ``u_data``
     - 41,896
     - 10,365
     - 16 fakeram7_256x256, 9 fakeregfile_128x64, 6 fakeregfile_32x46
     - 730
     - ``u_data.g_bank[3].g_half[0].u_ram.g_macro.g_row[0].g_col[0].g_256x256.u_macro (ce_in)``
   * - ``u_csr``
     - 8,864
     - 1,991
     - none
     - 422
     - ``u_csr.pslverr_r``
   * - ``top``
     - 21,034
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
Stage 1, rounds 0 to 2 (``stage1_r``)  629             732
Stage 2, rounds 3 to 5 (``stage2_r``)  737             825
=====================================  ==============  =====================

Stage 1 starts at the admission output register (``u_ingress.out_req_r``)
and stage 2 at the stage 1 register. Both stages meet the clock with more
than a quarter of the period to spare.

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

After the read register, the worst path from any input port into
``u_mshr`` starts at ``i_axi_bid``, and that is the figure given for it.

The skid register changes no latency. A stalled request now waits in it, so
``dbl_idx`` holds one more request while the tag stage stalls. The read
register adds one cycle from the acceptance of a read beat at the AXI4 port
to its fill write and its forwarded response. The unloaded read-hit path is
still nine cycles.

6. Failing Paths
================

The table below lists the paths that still miss the clock in the final runs.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Path
     - Slack (full, 128 KB)
     - Cause and state
   * - ``u_tag.d_req_r`` to the retirement state of ``u_mshr.u_trk``
       (``hold_r``, ``active_r``, ``phase_r``, ``o_trk_free_part``)
     - -242, -139
     - The search address and valid of ``dbl_tag`` are selected by its
       decision, so they reach ``dbl_mshr`` about 2,000 ps after the clock.
       The tracker search compares 42 address bits, and a tracker retires
       only without a match in the same cycle. Two changes in
       ``dbl_mshr_trk`` are in the RTL: the retirement is picked from the
       two lowest candidates chosen before the search arrives, and the final
       pick of the free pulse is made behind its register. The best slack
       seen was -116 and -139. The fix belongs in ``dbl_tag``, which must
       present its search from registers or from both candidate requests.
   * - ``u_tag.d_req_r`` to ``u_tag.pend_q``
     - -20, 115
     - The same late decision selects the entry pushed into the pending
       list. Earlier runs gave 75 ps for this path at full size.

In three runs of ``make synth`` whose RTL differed only away from the
arbitration path, its worst slack was -161, -314 and -430 ps, and the tracker
path moved between -116 and -242 ps with changes outside it. A single run
places these paths to within a few hundred ps only.

7. Size for Layout
==================

The 128 KB build has 325,739 cells, far past the 40,000 cells that the layout
flow takes in one block. It must be laid out unit by unit from the one
``syn/config.mk`` and ``syn/dbl_top.sdc``, and ``u_repl``, ``u_mshr``,
``u_ingress`` and ``u_data`` each stay above that limit on their own. About
one cell in fourteen is a buffer that synthesis builds for the fan-out limit,
and layout removes and rebuilds these. The table below gives the large
contributors and what makes them large.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 62

   * - Unit
     - Cells
     - Registers
     - Main contributor
   * - ``u_repl``
     - 128,758
     - 30,213
     - Sixteen metadata banks of 128 by 14 bits (1,792 bits each) stay in
       flops, because they are under the 4,096-bit macro threshold of the
       RAM wrappers. In the full-size build the same banks are 128
       fakeram7_256x32 macros and the unit has 10,012 cells. A lower
       threshold for this build would put each bank in one fakeram7_128x64.
   * - ``u_mshr``
     - 69,951
     - 8,266
     - The waiter chains (``link_r``, 64 by 6 bits with 64 read ports), 32
       tracker records with their 42-bit address compares against the search
       and the write-back buffer, and the 16-entry write-back address table
       searched by every miss.
   * - ``u_data``
     - 41,896
     - 10,894
     - The response staging (4 by 529 bits) and prefetch (2 by 529 bits)
       buffers and the bank output registers (4 lines of 512 bits) are flops.
   * - ``u_ingress``
     - 44,991
     - 7,632
     - The slot address table (``slot_addr_r``, 64 by 42 bits) has 65 read
       ports, one comparator per slot for same-address order and one for
       admission, and the 256-entry domain-to-partition lookup sits on the
       request port.
   * - ``top``
     - 21,034
     - 
     - Glue of ``dbl_top`` and logic merged across unit borders.
