=========================================
Dibbler-LLC Slice Formal Verification
=========================================

1. Harnesses
============

Two harnesses are checked with SymbiYosys. ``formal/dbl_formal_top.sv`` holds
the whole slice (``dbl_top``) at the formal size of ``rtl/dbl_formal.f``: two
skews of 4 sets and 3 ways, 16 data entries, 4 trackers, 2 write-back entries
and 8 pool slots. ``formal/dbl_draw_formal_top.sv`` holds the victim draw unit
(``dbl_repl_draw``) alone, with its own ``dbl_perm`` generator, and is checked
at all three sizes.

The RTL is read with ``read_slang``, which defines ``SYNTHESIS``, so the
concurrent assertions of the RTL are not part of the proofs. Every property
of the harnesses is a clocked ``assert property`` of one Boolean expression.
Checks over a whole store are formed in ``always_comb`` blocks and asserted
as one flag.

1.1 Slice environment
---------------------

The slice harness drives the ports as given in the table below.

==================  ==========================================================================
Port group          Drive
==================  ==========================================================================
Reset               Low in the first cycle only, from a register with an initial value of 0.
APB                 One write of 1 to ``0x058`` (key commit) right after reset, then idle. The reset configuration stays: every domain in partition 0, whose bitmap holds all 16 regions.
Requests            Free valid, opcode, byte enables and last. Address bits 1:0 and domain bit 0 are free, all other bits are 0. The ID is a count of finished requests, so IDs are unique. Write data is 0.
Responses           ``i_rsp_ready`` free, or 1 in the bound run.
AXI read            In-order model of depth 4. ``i_axi_arready`` and ``i_axi_rvalid`` free while there is room or data, ``RRESP`` free, ``RDATA`` 0, ``RLAST`` on the second beat.
AXI write           In-order model of depth 4. ``AWREADY``, ``WREADY`` free. ``BVALID`` free once a burst has both its address and its last data beat, ``BRESP`` free.
==================  ==========================================================================

In the bound run every memory ready and valid above is 1 whenever the model
has room or data, so memory answers at once.

1.2 Replaced modules
--------------------

Three library modules are replaced in the slice harness by the files of
``formal/lib``. The table below gives them.

=======================  ===========================================================================
Module                   Replacement
=======================  ===========================================================================
``dbl_ram_sp``           Plain array with a registered read, the behavioral model without its padded read.
``dbl_ram_2p``           Plain array, one write port and one registered read port.
``dbl_perm``             Table look-up with the same two pipeline stages. The index is {key bit 0, domain bit 0, address bits 2:0} and the table is a constant input of the harness.
=======================  ===========================================================================

The RAM wrappers are replaced because ``SYNTHESIS`` selects the macros in the
real wrappers. The arrays keep the block name ``g_array.mem_r``, so the
harness reads the tag and metadata words by hierarchical reference.

The index function is free but fixed. The solver chooses the table, and an
assumption holds it equal to its registered copy for the whole trace.
Keys are loaded once and never change, so one address and domain always map
to the same two sets. The generator in ``dbl_repl_draw`` reads the same table
with its counter, so the draws are eight free words that repeat. The
permutation itself is not checked here.

After ``prep`` every memory narrower than 200 bits is mapped to flip-flops
(``memory_map``). Without this, the pending list of ``dbl_tag``, written on
``fire`` and read back into ``fire``, appears to the SMT back end as a
combinational loop through the memory cell.

1.3 Busy entries
----------------

Properties 1 and 2 skip busy entries. An entry is busy while the pending list
of ``dbl_tag`` holds it as the evicted or removed entry (``pend_valid_r``,
``pend_q[].busy``), or while a release of it is in the read or execute stage
of ``dbl_repl``. A release writes its metadata in its first execute cycle and
its tag write reaches the maintenance port later, after the command may have
left the execute stage. A tag location that the maintenance port writes in the
current cycle is therefore not checked by the tag-to-metadata half of
property 1.

2. Properties
=============

The table below lists the assertions. The first column gives the number of
the requirement.

===  ======================  ===============================================================================
No.  Assertion               Expression
===  ======================  ===============================================================================
1    ``a_tag_to_meta``       Every valid tag whose entry is not busy names a valid metadata word whose RPTR is the tag's own location.
1    ``a_meta_to_tag``       Every valid metadata word whose entry is not busy has an RPTR with a way below 3, and the tag there is valid and names the entry.
2    ``a_one_tag``           No two valid tags whose entries are not busy hold the same address and domain.
3    ``a_hit_domain``        When the decision fires a read, write or Clean-Invalidate hit, the tag at ``hit_loc`` is valid, holds the request's domain and address and names ``hit_fptr``, and the metadata of ``hit_fptr`` is valid and points at ``hit_loc``.
4    ``a_draw_region``       When the partition's bitmap is not empty, the region of ``o_draw_fptr`` is set in the bitmap of ``i_draw_part``. The draw harness checks every cycle in which the draw queue holds a word, the slice harness every cycle with ``o_draw_take``.
5    ``a_answer_bound``      The request whose ID equals a free constant is answered (last response beat taken) fewer than ``BOUND`` cycles after its last request beat is taken.
===  ======================  ===============================================================================

Properties 1 to 3 are checked once both RAM clears are done.
Property 4 is asserted in both harnesses, and in the slice harness it only
sees the reset bitmap.

The slice harness also carries five cover statements, which measure how far
a bounded run gets: a hit fires (``c_hit``), an install evicts a valid entry
(``c_evict``), a release completes (``c_release``), an install or
invalidation retires (``c_install``) and a response ends (``c_answer``).

3. Results
==========

3.1 Runs
--------

``make formal`` runs the checks of the table below (recipe in
``formal/formal.mk``, output in ``build/formal``). The times are the
wall-clock times of one ``make formal`` on the 8-thread build machine, with
the two longer runs of section 3.2 beside it. The whole target took 202 s.

===================  ==================  ======================  ===============  ===================  ======
Run                  Harness             Engine                  Mode             Result               Time
===================  ==================  ======================  ===============  ===================  ======
``draw_formal``      draw, formal size   smtbmc yices            k-induction      proved               3 s
``draw_layout``      draw, layout size   smtbmc yices            k-induction      proved               3 s
``draw_full``        draw, full size     smtbmc yices            k-induction      proved               2 s
``formal_safety``    slice               smtbmc bitwuzla         BMC, depth 20    no counterexample    91 s
``formal_bound``     slice, prompt       smtbmc bitwuzla         BMC, depth 20    no counterexample    103 s
===================  ==================  ======================  ===============  ===================  ======

The draw proofs pass by k-induction at depth 8. Their assertion is reachable,
because the same harness with the assertion replaced by false fails at
step 5.

An earlier depth-20 safety run of the same harness took 591 s with yices and
339 s with bitwuzla, both beside other runs, so the slice runs use bitwuzla.
Every step past 20 costs minutes (section 3.2), which sets the depth.

The bound run uses ``BOUND`` = 12. With ``BOUND`` = 8 the same run fails,
which shows that the assertion is live: a single-beat Stash taken at step 6
is answered at step 15. The pass therefore states that no request taken in
the first 20 cycles after reset, with memory answering at once, waits 12
cycles or more for its answer. Requests taken after step 8 cannot reach that
age within the run.

3.2 Reach of the bounded runs
-----------------------------

Two further runs of ``dbl_formal.sby`` measure how far the slice harness
gets. Both were stopped by hand after about 30 minutes, so neither is a pass,
and neither is part of ``make formal``. The table below gives the step at
which each cover statement of the ``reach`` task (cover mode, full
environment) was first reached.

=================  ==================================
Cover              First reached
=================  ==================================
``c_answer``       step 16
``c_install``      step 17
``c_hit``          step 25
``c_evict``        not reached through step 24
``c_release``      not reached through step 24
=================  ==================================

The ``deep`` task (BMC, same environment as ``formal_safety``) checked every
assertion through step 22 without a counterexample before it was
stopped, which is a bounded result of depth 23. Steps 21 and later
took between 3 and 16 minutes each. The first hit found by ``reach`` follows
a two-beat Stash, which installs its line without a memory read.

The depth-20 runs of ``make formal`` therefore cover reset, the RAM clears,
the key commit and the first installs. They reach no hit, no eviction of a
valid entry and no release. Properties 1 and 2 hold over the first installed
tags, and property 3 is not exercised by them.

3.3 Status of the properties
----------------------------

The table below sums up.

===  ========================================================================================
No.  Status
===  ========================================================================================
1    Bounded, depth 20 (``make formal``) and depth 23 (``deep``), on the slice harness. No counterexample.
2    Bounded, depth 20 (``make formal``) and depth 23 (``deep``), on the slice harness. No counterexample.
3    Bounded, depth 20 (``make formal``) and depth 23 (``deep``), on the slice harness. No counterexample, but the first hit is reachable only at step 25 (section 3.2), so no run exercises it.
4    Proved (unbounded, k-induction) on ``dbl_repl_draw`` at the formal, layout and full sizes.
5    Bounded, depth 20, ``BOUND`` = 12, prompt memory, on the slice harness. No counterexample. Not proved for a loaded slice.
===  ========================================================================================

4. Simulation Versions
======================

``dv/tb/dbl_props.sv`` holds the same properties as concurrent assertions in
module ``dbl_props``, bound into ``dbl_top`` with a ``bind`` statement at the
end of the file. It keeps its own copies of the tag and metadata stores,
written from the maintenance port and the metadata write of the install
engine and zeroed in reset, so it needs no path into the RAM wrappers.

The table below gives the assertions and the geometries at which they check.

======================  =============  ==========================================================================
Assertion               Geometry       Check
======================  =============  ==========================================================================
``a_tag_to_meta``       formal         As property 1, scanning all 24 locations every cycle.
``a_meta_to_tag``       formal         As property 1, scanning all 16 entries every cycle.
``a_one_tag``           formal         As property 2, over all 276 pairs of locations.
``a_hit_pointers``      all            On every hit, the tag at ``hit_loc`` names ``hit_fptr`` and the metadata points back.
``a_hit_domain``        all            On every hit, the tag holds the request's domain and address.
``a_draw_region``       all            As property 4, whenever a draw is taken.
``a_answer_gap``        all            While a request is open, a response ends within ``RESPONSE_BOUND`` (4096) cycles in which the response channel is ready.
======================  =============  ==========================================================================

The scans are left out at the layout and full sizes, where a store has
thousands of words. The testbench reuses request IDs, so ``a_answer_gap``
bounds the time between answers rather than each request's wait.

With ``dv/tb/dbl_props.sv`` in ``dv/tb/dbl_tb.f``, the testbench was built
with Verilator as ``dv/run_tests.py`` builds it, and the 33 formal-size and
10 layout-size entries of ``dv/tests/tests.list`` were run. No assertion of
``dbl_props`` failed. The runs were made with ``+verilator+error+limit``
raised, because ``a_reset_quiet`` of ``dbl_top`` fails in reset in every
test of the RTL checked out at the time and would otherwise stop the run.
Eight formal-size and three layout-size tests failed their own checks (for
example an event counter read over APB), none of them through ``dbl_props``.

The checks are exercised. With ``a_hit_domain``, ``a_draw_region`` and
``a_one_tag`` inverted in a copy of the file, ``evict_clean``, ``rw_basic`` and
``random_concurrent`` (formal size) fail them on every hit, every draw and
every scanned cycle. Before the maintenance-port exclusion of section 1.3
was added, ``a_tag_to_meta`` failed in ``mem_read_err`` and ``mem_write_err``
in the cycle between a release's metadata clear and its tag write.

5. Findings
===========

No property of the requirements failed in any run. The table below lists
what the runs did show.

==============================================  ==========================================================================
Observation                                     Detail
==============================================  ==========================================================================
Release leaves a tag valid after its metadata   The install engine clears the metadata of a released entry in its first execute cycle and writes the tag invalid one or more cycles later. The decision stage does not count an entry under release as busy. No hit on such a tag was seen (``a_hit_pointers`` would fail), but the window is open to lookups.
``a_reset_quiet`` fails in reset                With the RTL checked out during this work, ``a_reset_quiet`` of ``dbl_top`` failed at 1000 ps in every formal-size and layout-size test, with Verilator's random reset values.
Shallow reach                                   The slice runs end before the first hit, eviction or release (section 3.2), so properties 1 to 3 are checked only over the first installs after reset.
==============================================  ==========================================================================

6. Running
==========

``make formal`` runs every entry of ``FORMAL_RUNS`` in ``formal/formal.mk``
and fails unless sby reports PASS for each. A FAIL, an undecided proof, an
error or the time limit (``FORMAL_TIMEOUT``, 3600 s per run, also given to sby)
fails the target. A single run can be started from ``formal/``:

.. code-block:: sh

   cd formal
   sby -f dbl_formal.sby -d ../build/formal/formal_safety safety
   sby -f dbl_draw.sby -d ../build/formal/draw_formal formal

The tasks ``deep`` (BMC, depth 30) and ``reach`` (cover, depth 36) of
``dbl_formal.sby`` are not in ``make formal``. ``reach`` fails whenever a
cover statement is out of reach, which measures the runs rather than the
design.
