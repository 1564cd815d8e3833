=====================================
Dibbler-LLC Slice Formal Verification
=====================================

1. Harnesses
============

The formal checks run on five harnesses under SymbiYosys. The table below
lists them with the run files that read them.

==================================  =================================================================================================  =======================================================
Harness                             Design under check                                                                                 Run files
==================================  =================================================================================================  =======================================================
``formal/dbl_formal_top.sv``        The whole slice (``dbl_top``) at the formal size                                                   ``dbl_formal.sby``, ``dbl_part.sby``, ``dbl_bound.sby``
``formal/dbl_draw_formal_top.sv``   The victim draw unit (``dbl_repl_draw``) with its generator, at the formal, layout and full sizes  ``dbl_draw.sby``
``formal/dbl_tag_bound_top.sv``     The tag stage (``dbl_tag``) with its RAM, compare and conflict units                               ``dbl_bound.sby``
``formal/dbl_quota_formal_top.sv``  The read issue unit (``dbl_mshr_read``), which binds trackers at AR issue                          ``dbl_quota.sby``
``formal/dbl_wbb_formal_top.sv``    The reservation unit (``dbl_mshr_resv``) with the write-back buffer (``dbl_mshr_wbb``)             ``dbl_wbb.sby``
==================================  =================================================================================================  =======================================================

The formal size (``DBL_CFG_FORMAL``) has two skews of 4 sets and 3 ways, 16
data entries, 6 miss entries, 4 trackers, 2 write-back entries and 8 pool
slots. The RTL is
read with ``read_slang``, which defines ``SYNTHESIS``, so the concurrent
assertions of the RTL are compiled out and take part in no run. Every
property of the harnesses is a clocked ``assert property`` of one Boolean
expression, and checks over a whole store are formed in ``always_comb``
blocks and asserted as one flag. The harnesses read internal state by
hierarchical reference, so a renamed register of the tag stage, the draw
unit, the install engine, the miss entries (``u_mshr.u_ent``), the read
issue unit or the reservation unit breaks their elaboration.

1.1 Slice harness
-----------------

``dbl_formal_top`` holds ``dbl_top``, a memory model, a register script and
two checker modules. ``dbl_formal_part`` (``formal/dbl_formal_part.sv``,
instance ``u_part``) holds property 4 and its invariants, and
``dbl_formal_bound`` (``formal/dbl_formal_bound.sv``, instance
``g_bound.u_bound``) holds property 5. The bound checker is present only when
``MEM_LATENCY`` is set, because its free state alone kept the induction of
``cut_induct`` open for more than 15 minutes, against 140 s without it. The harness drives the ports as given in the table below.

==========  =======================================================================================================================================================================================================
Port group  Drive
==========  =======================================================================================================================================================================================================
Reset       Low in the first cycle only, from a register with an initial value of 0.
APB         The register script of section 1.2, then idle.
Requests    Free valid, opcode, byte enables and last. Address bits 1:0 and domain bit 0 are free, all other bits are 0. The ID is a count of finished requests, so every ID of a trace is unique. Write data is 0.
Responses   ``i_rsp_ready`` free, or 1 when ``MEM_LATENCY`` is set.
AXI read    In-order model of depth 4. ``ARREADY`` and ``RVALID`` free while there is room or data, ``RRESP`` free, ``RDATA`` 0, ``RLAST`` on the second beat.
AXI write   In-order model of depth 4. ``AWREADY`` and ``WREADY`` free, ``BVALID`` free once a burst has its address and its last data beat, ``BRESP`` free.
==========  =======================================================================================================================================================================================================

When ``MEM_LATENCY`` is M (1 or more), every memory ready and valid is raised
no later than M cycles after the model has room or data for it, and a raised
``RVALID`` or ``BVALID`` holds until it is taken. With M = 1 memory answers
at once. With ``MEM_LATENCY`` = 0 they stay free, and a raised valid may
drop before it is taken, which allows more than an AXI slave may do.

The harness takes the parameters of the table below.

==================  =======  ========================================================================================
Parameter           Default  Effect
==================  =======  ========================================================================================
``MEM_LATENCY``     0        Memory answer bound M in cycles, 0 for free memory. Enables ``a_answer_bound`` when set.
``BOUND``           40       Response bound of ``a_answer_bound`` in cycles.
``PARTS``           0        Register script with two partitions (section 1.2).
``INDUCT``          0        Adds the store invariants of section 5.2.
``BIJECTION_ONLY``  0        Asserts property 1 only, with the invariants, and drops the checks of ``u_part``.
``PARTITION_ONLY``  0        Asserts the checks of ``u_part`` only, with the partition invariants of section 5.3.
``REACH``           0        Asserts that event n of the cover table (1 to 10) never happens (``a_reach``).
``PAST_HOLDS``      0        Assumes that properties 1 to 3 held in the previous cycle (section 2.4).
==================  =======  ========================================================================================

1.2 Register script
-------------------

The script writes one register every two cycles from the first cycle after
reset, in the order of the table below. Without ``PARTS`` only the key commit
is written, and the reset configuration stays, with every domain in
partition 0, whose bitmap holds all 16 regions. The bitmap B is a free
constant of the trace (``i_part1_regions``), so the solver picks every split
of the 16 regions, an empty partition included.

=====  ===========================  =====
Order  Register                     Value
=====  ===========================  =====
1      ``KEY_COMMIT`` (0x058)       1
2      ``PART_REGIONS[0]`` (0x100)  not B
3      ``PART_REGIONS[1]`` (0x110)  B
4      ``DOMAIN_PART[1]`` (0x404)   1
=====  ===========================  =====

The shadow key words are never written, so the committed keys are the free
initial values of the shadow registers. Write 2 removes B from partition 0,
and the walker then holds B until it has walked it, which starts only after
the RAM clear. Write 3 is refused with ``PSLVERR`` while B waits or is
walked, and the script repeats it until it is taken. Domain 1 moves to
partition 1 only after that, so partition 1 gains its regions under traffic.
Regions leave a partition only in write 2, which ends before the tag RAM
clear does.

1.3 Draw unit harness
---------------------

``dbl_draw_formal_top`` drives ``dbl_repl_draw`` from free inputs in every
cycle: the partition of the draw port, the take, the bitmaps of every
partition, the generator key and reseed, and the tracker locks. It uses the
real ``dbl_perm``. It is read three times, with ``DBL_CFG_FORMAL``, with
``DBL_CFG_LAYOUT`` and with neither define for the full size. The unit
presents two candidates, the queue head (``o_draw_*``) and the word behind
it (``o_draw_next_*``), and property 4 is asserted for both.

The induction needs three invariants of the unit, which the checker module
``dbl_draw_check`` (``formal/dbl_draw_check.sv``) holds. A ``bind``
statement at the end of that file places it in every ``dbl_repl_draw``
(instance ``u_check``), so the draw harness and the slice harness check the
same three assertions. The queue fill never exceeds four words
(``a_gen_fill``), every queued rank is below its region count for every
count from 1 to 16 (``a_rank_range``), and the registered region counts and
counts of set bits below each region agree with the registered bitmaps
(``a_region_counts``). The runs of ``dbl_formal.sby`` and the bounded tasks
``quiet_bmc`` and ``free_bitmap`` remove the checker's assertions, because
the draw proofs hold them for every input of the unit.

1.4 Tag stage harness
---------------------

``dbl_tag_bound_top`` holds ``dbl_tag`` with ``dbl_tag_ram``, ``dbl_tag_cmp``
and ``dbl_tag_conf`` (``formal/tag.f``), the RAM wrapper replaced as in
section 2.1. Every other input of the stage is free in every cycle: lookups,
modes, bitmaps, locks, the miss-entry search, the draw port, the relocation
index, the install engine and miss-entry handshakes and the maintenance port
(four operations and a two-bit retire count).
Reset is low in the first cycle only. The harness counts the draw tries of
the held operation and checks the redraw and replay rules of property 5
(section 3.1) whatever the rest of the slice does.

1.5 Tracker quota harness
-------------------------

``dbl_quota_formal_top`` (``formal/dbl_quota_formal_top.sv``, file list
``formal/quota.f``) holds the read issue unit ``dbl_mshr_read``, which binds
trackers to miss entries at AR issue. Every input is free in every cycle:
the entries that ask for a read and their partitions, the AR handshake, the
read beats and the tracker frees at the port. Four assumptions restrict
them. The minimums and maximums are constants of the trace that follow the
register rules (every maximum from 1 to ``TRACKERS`` and at least its
minimum, the minimums summing to at most ``TRACKERS - 1``), a read beat
and a free name a bound tracker, and a waiting entry keeps its read request
until it is picked. The checker module
``dbl_quota_check`` (``formal/dbl_quota_check.sv``) is bound into every
``dbl_mshr_read`` by a ``bind`` statement and holds the assertions of the
table below. Its checks wait after a change of a minimum until every tracker
is free, because a raised minimum cannot take back bound trackers.

=====================  ============================================================================================================================================
Assertion              Statement
=====================  ============================================================================================================================================
``a_quota_counts``     The free count and the counts per partition agree with the bound trackers and their partitions.
``a_quota_order``      The waiting reads are in a strict age order, so an eligible read always has an oldest one to pick.
``a_quota_rows``       Every row of the age matrix names waiting entries only, also the row that a picked entry keeps.
``a_quota_flags``      A partition whose registered quota flag is set may take a tracker under the rule of the interface specification, section 8.2, on the current counts.
``a_quota_reserve``    The free trackers are at least the sum over all partitions of their unmet minimums.
``a_quota_no_starve``  A partition below its minimum with a read waiting is refused a tracker in at most one cycle in a row while another partition holds more than its own minimum.
=====================  ============================================================================================================================================

``a_quota_no_starve`` is the property of the design review, item V3, at the
formal size. It allows one refusal, because the quota flags are registered
from the counts of the cycle before and a partition that has just fallen
below its minimum is seen there only one cycle later. The other five
assertions are the invariants that its induction needs.

1.6 Write-back reservation harness
----------------------------------

``dbl_wbb_formal_top`` (``formal/dbl_wbb_formal_top.sv``, file list
``formal/wbb.f``) holds the reservation unit ``dbl_mshr_resv`` and the
write-back buffer ``dbl_mshr_wbb``, connected as ``dbl_mshr`` connects them.
The decisions, the returned reservations, the allocations, the beat writes
and memory are free in every cycle, under the assumptions of the table
below. They follow the reservation rules of the interface specification,
section 8.5. The walker slots are a free constant of the trace. Addresses
have one free bit, so two entries can hold one address.

==================  ==========================================================================================================================================================
Assumption          Statement
==================  ==========================================================================================================================================================
``a_env_dec``       A decision takes a reservation, drops one or waits, at most one of the three.
``a_env_take``      A take is made by the decision that holds a claim, or when the count that the tag stage saw a cycle earlier, less its own take of that cycle, is not 0.
``a_env_claim``     A claim starts only when that count is not 0 and no decision is presented, and it ends with the next decision.
``a_env_wait``      A wait is decided only when that count is 0 and no claim is held, for a miss entry that does not wait.
``a_env_uses``      Allocations, drops, give-backs and returned uncached writes never exceed the reservations held.
``a_env_req_hold``  An uncached write that loses its cycle to a victim allocation asks again in the next cycle.
``a_env_beat``      Beats are written only to busy entries whose address has not been issued.
``a_env_b``         A write response comes only for an entry whose last beat memory has taken and which the buffer holds as busy and issued.
==================  ==========================================================================================================================================================

The claim stands for a decision that has passed its check of the count and
runs its draws or conflict engine. It reaches the unit in the cycle after
that check, as ``o_wbb_claim`` of ``dbl_tag_dec`` does. With ``MEM_LATENCY`` set to M, memory takes every
address and beat and answers every last beat within M cycles, no entry is
held behind a read, and the timing of the decision side is limited as the
table below gives. ``HAND_HOLD`` and the two beat cycles are the terms of
the all-dirty rate in the interface specification, section 10, and
``CLAIM_HOLD`` is the four locked draws of section 5.4.

==============  =======  =================================================================================
Parameter       Default  Limit
==============  =======  =================================================================================
``TAKE_HOLD``   4        Cycles from a take to the allocation or return of the reservation.
``HAND_HOLD``   11       Cycles from a hand-off to the allocation or return of the reservation.
``CLAIM_HOLD``  8        Cycles from the start of a claim to its decision, four draws of two cycles.
``ROUND_TRIP``  8        Round trip ``T_w`` of the bound, from the AW handshake to the B handshake.
==============  =======  =================================================================================

Both beats of an entry are written in the two cycles after its allocation.
The reservations are anonymous, so the harness takes the one closest to its
limit as the one used. It keeps its own record of the waiting operations,
which miss entries wait, which of them are walker operations, and their
decision order, and checks the assertions of the table below.
``dbl_resv_check`` (``formal/dbl_resv_check.sv``) is bound into
``dbl_mshr_resv`` and holds the first three.

===================  ================================================================================================================================================================
Assertion            Statement
===================  ================================================================================================================================================================
``a_resv_entries``   The free count and the busy entries add up to ``WBB_ENTRIES``, so no entry is lost.
``a_resv_free``      The reservations never exceed the free entries.
``a_resv_avail``     The count shown to the decision is at most the free entries less the reservations, and 0 while any operation waits.
``a_resv_held``      The reservation count equals the reservations that the decision side holds, with the returned uncached writes that the unit counts a cycle later.
``a_alloc_taken``    A victim allocation always finds a free entry, so it is never refused.
``a_req_granted``    An uncached write allocation that no victim allocation takes the cycle from is granted.
``a_avail_waiting``  While the harness record holds a waiting operation, the count shown is 0.
``a_seen_room``      The count that the tag stage uses is never above the free entries less the reservations.
``a_claim_room``     While a claim is held, a free entry is not reserved.
``a_lists``          Each wait list holds its waiting operations from the head in decision order, and its pointers agree with its count.
``a_handoff_order``  A freed entry is handed to the oldest waiting walker operation, and with none waiting to the waiting miss entry decided first.
``a_w_after_aw``     Write data comes only after the address of its burst.
``a_b_pend``         Every write that the memory model holds as open is busy and issued in the buffer.
``a_round_trip``     With M set, every write is answered within ``ROUND_TRIP`` cycles of its AW handshake.
``a_wait_bound``     With M set, a waiting operation is handed an entry within (1 + floor(N / ``WBB_ENTRIES``)) x (``ROUND_TRIP`` + 16) cycles of its decision.
===================  ================================================================================================================================================================

In ``a_wait_bound``, N counts the operations that were waiting when the
operation was decided, and for a miss entry also the walker operations
decided while it waits, because these are served first. The covers
``c_handoff_miss``, ``c_handoff_walker_first`` and ``c_two_waiting`` show a
hand-off to a miss entry, a walker operation served ahead of a waiting miss
entry, and two waiting operations with the buffer full.

2. Abstractions
===============

2.1 Library modules and the index table
---------------------------------------

Three library modules are replaced in the slice and tag stage harnesses by
the files of ``formal/lib``, as given in the table below.

==============  =====================================================================
Module          Replacement
==============  =====================================================================
``dbl_ram_sp``  Plain array with a registered read.
``dbl_ram_2p``  Plain array, one write port and one registered read port.
``dbl_perm``    Table look-up with the same two pipeline stages (slice harness only).
==============  =====================================================================

The RAM wrappers are replaced because ``SYNTHESIS`` selects the macros in
the real wrappers. The arrays keep the block name ``g_array.mem_r``, through
which the slice harness reads the tag words (``u_tag.u_ram``) and the four
metadata banks of four entries per word (``u_repl.g_bank``).

The look-up that replaces ``dbl_perm`` selects a word of the index table with
{key bit 0, domain bit 0, address bits 2:0}. The harness takes the table from
its input in the reset cycle and holds it for the rest of the trace, so the
solver chooses any table and no assumption is needed. A run therefore holds
for every fixed assignment of sets to the addresses and domains the harness
drives, which includes the assignment of the real permutation, and the
permutation itself is not checked. The keys never change after the commit,
so an address and domain always map to the same two sets. The generator of
``dbl_repl_draw`` reads the same table with its counter, so the draws are
eight free words that repeat.

Memories narrower than 200 bits are mapped to flip-flops after ``prep``
(``memory_map``) in the slice and tag stage runs. Without this, the pending
list of ``dbl_tag``, written on ``fire`` and read back into ``fire``,
appears to the SMT back end as a combinational loop through the memory cell.
The ``abc bmc3`` runs of ``dbl_formal.sby`` (task tag ``aig``) map every
memory, so that a counterexample names the initial words of the wide RAMs
and can be replayed.

2.2 Cut points of the data RAMs
-------------------------------

Most of the slice's state reaches no check. A cone-of-influence count taken
bit by bit on the netlist after ``prep``, with memories counted by column,
finds 10,201 of the 58,367 state bits in the cone of the assertions,
assumptions and covers. The rest is payload.

The runs of ``dbl_formal.sby`` carry the task tag ``lean``, which makes the
read ports of 13 RAMs free inputs (``cutpoint``): the eight data banks, the
line buffer (``bank_line_r``), the hold buffer, the two pool RAMs and the
write-back RAM. None of their bits is in the cone of a check, so the cut
changes nothing a check observes, and a witness trace of the cut model is a
trace of the slice. The cut model keeps 13,643 flip-flop bits and 25,352
RAM bits, of which ``abc`` keeps 10,309 latches after it drops what no output
reads. No field was narrowed to a constant. The runs of ``dbl_part.sby`` and
``dbl_bound.sby`` do not use these cut points.

2.3 Busy entries
----------------

Properties 1 and 2 skip busy entries. An entry is busy while the pending list
of ``dbl_tag`` holds it as the evicted or removed entry (``pend_valid_r``,
``pend_q[].busy``). A release needs no term of its own, because the install
engine clears the metadata in the cycle the maintenance port takes the tag
write (``meta_clear_now`` of ``dbl_repl``), and the two stores change at the
same clock edge. Properties 1 to 3 and ``a_move_free`` are checked once both
RAM clears are done (``stores_live``), which is from step 13.

2.4 Past holds
--------------

With ``PAST_HOLDS`` = 1 the harness assumes that properties 1 to 3 held in
the previous cycle. The first failure of any assertion of a trace comes
after cycles in which properties 1 to 3 all held, so the assumption removes
no first counterexample, and a bounded pass states the same as without it.
The solver no longer searches traces that have already broken a store
property. Without the assumption the ``safety`` check reached step 21 after
two minutes in the engine and did not finish step 22 in five more. The
witness runs of section 5.2 use the same assumption. It only removes traces,
so their traces are real, and they show that hits, evictions, releases,
write-backs and replayed hits stay reachable under it.

2.5 Partition cut model
-----------------------

The unbounded proof of property 4 on the slice (``cut_induct``) and the
tasks ``quiet_bmc``, ``free_bitmap`` and ``cut_reach`` run on a cut model.
``formal/cut.ys`` replaces the signals of the table below by inputs that are
free in every cycle, and logic that then drives no check is removed. A cut
only adds behaviour, so an assertion that holds on the cut model holds on the
slice, while a reached cover shows only that the cut model reaches it. The
tag stage (lookup control, compare, decision, pending list, conflict engine
and the clear counter of the tag RAM), the draw unit without its generator,
the register file and the register script are kept exact.

==============================================================  =================================================================
Cut signals                                                     Replaced unit output
==============================================================  =================================================================
``idx_valid``, ``idx_req``, ``idx_set``                         Lookups from the index unit, any request and sets.
``reloc_idx_ready``, ``reloc_set_valid``, ``reloc_set``         Relocation index of the other skew.
``lock_valid``, ``lock_fptr``, ``search``, ``alloc_*``          Held entries, miss-entry search and allocation.
``repl_quiet``, ``move_*``, ``rcmd_ready``, ``dec_dcmd_ready``  Install engine handshakes.
``maint``, ``maint_retire``                                     Tag writes and retirements of the install engine.
``usable_ways``, ``tie_skew1``, ``reloc_attempts``              ``MODE`` fields, so relocation is on or off at will.
``u_tag.rd_tag``                                                Tag RAM read data.
``u_repl.u_draw.gen_out``                                       Generator words of the draw unit.
``u_csr.walk_regions``                                          Regions the walker holds, so write 3 is taken or refused at will.
==============================================================  =================================================================

The cut proofs take checks of ``dbl_formal_part`` as assumptions
(``chformal -assert2assume``). ``a_conf_miss`` removes behaviour that only
the free tag data gives and is assumed by the bounded cut runs only,
``a_scope_parts`` restates what the script's domains give the index unit,
and ``a_scope_split`` limits the scope of the proof. The table below gives
them.

=================  ===========================================================================================
Assumption         Statement
=================  ===========================================================================================
``a_conf_miss``    While the conflict engine runs, the decision's operation does not turn into a hit.
``a_scope_parts``  Every lookup carries partition 0, or partition 1 once write 3 of the script has been taken.
``a_scope_split``  The script's B is neither empty nor all 16 regions.
=================  ===========================================================================================

The unbounded proof (``cut_induct``) no longer assumes ``a_scope_parts``.
Its lookups carry any of the 16 partitions in every cycle, those of the
script's domains among them, so the proof covers every assignment of domains
to partitions and needs nothing from the index unit or the domain table. It
drops ``a_scope_parts`` and the invariant ``a_inv_parts`` that rests on it,
and adds ``a_inv_empty`` (section 5.3). ``quiet_bmc`` and ``cut_reach`` still
assume ``a_scope_parts``.

The unbounded proof (``cut_induct``) does not assume ``a_conf_miss``. The
decision of ``dbl_tag`` is held while the conflict engine runs, whatever the
engine's outcome (``conf_wait`` of ``dbl_tag_dec``), so a re-read that turns
the held miss into a hit only delays the hit until the engine is done. The
invariant ``a_inv_conf_hold`` therefore allows a read or write hit as well as
a miss that installs while the engine runs. ``a_conf_miss`` is still asserted
on the uncut slice by ``safety`` to depth 28 in the reset configuration and by
``bmc`` to depth 20 with both partitions, and it is assumed by ``quiet_bmc``
and ``cut_reach``. ``a_scope_split`` is a limit of the proof, not a fact of the
slice. A split with an empty partition is checked only by ``quiet_bmc`` and
``free_bitmap``, which are bounded.

3. Properties
=============

3.1 Assertions
--------------

The table below lists the assertions of the properties. The first column
gives the number of the requirement.

===  ======================  =======  ===================================================================================================================================================================================================================================
No.  Assertion               Harness  Expression
===  ======================  =======  ===================================================================================================================================================================================================================================
1    ``a_tag_to_meta``       slice    Every valid tag whose entry is not busy names a valid metadata word whose RPTR is the tag's own location.
1    ``a_meta_to_tag``       slice    Every valid metadata word whose entry is not busy has an RPTR with a way below 3, and the tag there is valid and names the entry.
2    ``a_one_tag``           slice    No two valid tags whose entries are not busy hold the same address and domain.
3    ``a_hit_domain``        slice    When the decision fires a read, write or Clean-Invalidate hit, the tag at ``hit_loc`` is valid, holds the request's domain and address and names ``hit_fptr``, and the metadata of ``hit_fptr`` is valid and points at ``hit_loc``.
4    ``a_draw_region``       draw     With ``o_draw_valid`` and a bitmap that is not empty, the queue head lies in a region of the current bitmap of ``i_draw_part``.
4    ``a_draw_next_region``  draw     As ``a_draw_region`` for ``o_draw_next_fptr`` with ``o_draw_next_valid``.
4    ``a_draw_region``       slice    When a victim draw is taken (``draw_try``) and the partition is not empty, the registered candidate (``d_cand_fptr_r``) lies in the current bitmap of the request's partition.
4    ``a_install_region``    slice    When the decision fires an install, the entry it evicts (``dec_fptr``) lies in the current bitmap of the request's partition.
4    ``a_move_free``         slice    When the install engine takes a relocation move, the target way holds no valid tag. Left out with ``PARTITION_ONLY``.
4    ``a_conf_quiet``        slice    While the conflict engine runs, the decision does not fire.
4    ``a_conf_miss``         slice    While the conflict engine runs, the decision's operation is not a hit.
5    ``a_answer_bound``      slice    The request whose ID equals a free constant is answered (last response beat taken) fewer than ``BOUND`` cycles after its last request beat is taken. Only with ``MEM_LATENCY`` set, where the response port is always ready.
5    ``a_tries_match``       tag      The harness count of draw tries of the held operation equals the stage's own count.
5    ``a_tries_limit``       tag      No operation makes a fifth draw try.
5    ``a_try_ends``          tag      A draw try either fires or redraws, and it redraws only before the fourth try.
5    ``a_give_up_fires``     tag      The fourth locked draw fires an uncached decision without an install.
5    ``a_replay_no_merge``   tag      A replay never merges into a miss entry.
5    ``a_replay_primary``    tag      A replay that is neither squashed nor in error and needs a tracker fires ``DEC_REPLAY_PRIMARY``, or ``DEC_REPLAY_WBB_WAIT`` when it finds no write-back entry, of its own miss entry.
5    ``a_primary_own``       tag      Every ``DEC_REPLAY_PRIMARY`` and ``DEC_REPLAY_WBB_WAIT`` comes from a replay and names the replay's own miss entry.
===  ======================  =======  ===================================================================================================================================================================================================================================

In the slice harness property 4 sees two partitions only with ``PARTS`` set,
and otherwise the reset bitmap, which holds every region. Without a write of
``MODE`` the slice makes no relocation, so ``a_move_free`` is exercised on the
slice only in simulation (section 6).

3.2 Evicted entry of an install
-------------------------------

Every install names the entry it evicts in its install command (``dec_fptr``
of ``dbl_tag``), and ``a_install_region`` checks that entry. The table below
gives it for every kind of install.

======================================  ==========================================================================
Install                                 Evicted entry
======================================  ==========================================================================
Drawn victim of a Read, Write or Stash  The registered candidate of the decision (``d_cand_fptr_r``).
Drawn victim after a relocation         The registered candidate, drawn after the move into the way left.
Conflict choice                         The entry of the picked tag (``pick_fptr_r`` of ``dbl_tag_conf``).
Relocation move                         None. The tag keeps its entry and moves to an empty way (``a_move_free``).
======================================  ==========================================================================

3.3 Covers
----------

The slice harness carries the cover statements of the table below, which
measure how far a run gets. The events that carry a number can also be
asserted never to happen with ``REACH`` = n, so that the counterexample of a
bounded run is a trace to the event.

==========================  ===========  =========  ==============================================================================
Cover                       Module       ``REACH``  Event
==========================  ===========  =========  ==============================================================================
``c_hit``                   harness      1          A hit fires.
``c_evict``                 harness      2          An install evicts a valid entry.
``c_writeback``             harness      3          A write-back address is taken on AW.
``c_release``               harness      4          A release completes.
``c_replay_hit``            harness      5          A replayed waiter hits.
``c_answer``                harness      6          A response ends.
``c_install``               harness      7          An install or invalidation retires.
``c_replay_primary``        harness      8          A replayed waiter misses and becomes the primary of its miss entry (the R3 path).
``c_give_up``               harness      9          A miss is served uncached after four locked draws (the R7 path).
``c_part1_install``         harness      10         An install of partition 1 fires.
``c_install_drawn``         ``u_part``              An install of a drawn victim fires.
``c_install_choice``        ``u_part``              A conflict choice fires.
``c_install_relocated``     ``u_part``              An install fires after a relocation.
``c_part1_install``         ``u_part``              An install of partition 1 fires.
``c_part1_regions``         ``u_part``              Partition 1 holds a region.
``c_move``                  ``u_part``              The install engine takes a relocation move.
``c_watch_answer``          ``u_bound``             The watched request is answered.
``c_watch_loaded``          ``u_bound``             The watched request is taken while two or more other requests are open.
``c_watch_entries_full``    ``u_bound``             The watched request is taken while all six miss entries are active.
``c_watch_replay_primary``  ``u_bound``             The watched request misses on replay and becomes its miss entry's primary.
``c_watch_give_up``         ``u_bound``             The watched request is served uncached after four locked draws.
==========================  ===========  =========  ==============================================================================

The draw harness covers a take of the head (``c_draw_take``) and a take with
a valid second word (``c_draw_next``). The tag stage harness covers a give-up
(``c_give_up``) and a replay that becomes its miss entry's primary
(``c_replay_primary``).

4. Runs
=======

4.1 Targets
-----------

``make formal`` runs the short set of ``FORMAL_RUNS`` in
``formal/formal.mk``, named the CI set there, and ``make formal-deep`` the
longer runs of ``FORMAL_DEEP_RUNS``. ``.ci/run`` runs ``make formal``. Every
run is a make target of its own, named after the file without its ``dbl_``
prefix and the task (``formal-part_cut_induct``), so ``make -j`` runs them
side by side, and the output is written to ``$(BUILD)/formal``. A run passes
only when sby meets the task's expectation, PASS, or FAIL for a witness task
that expects the counterexample of its reach event. A FAIL, an undecided
proof, an error, a missing status file or the time limit
(``FORMAL_TIMEOUT``, 3,600 s per run) fails the target. A witness or cover
run whose step cannot be read from its log fails too. A single run can be
started from ``formal/``:

.. code-block:: sh

   cd formal
   sby -f dbl_formal.sby -d ../build/formal/formal_safety safety

4.2 Tasks
---------

The table below lists every task of the run files and the target that runs
it. Tasks marked "by hand" are in neither target. A cover task fails while a
cover is out of reach, which measures the run rather than the design, and
the induction tasks of the store properties have no passing result.

==================  ======================================================================  ===========================================  ===============  ==========================  ===============
File                Task                                                                    Model                                        Engine           Mode                        Target
==================  ======================================================================  ===========================================  ===============  ==========================  ===============
``dbl_draw.sby``    ``formal``, ``layout``, ``full``                                        draw, three sizes                            smtbmc yices     k-induction, depth 8        ``formal``
``dbl_draw.sby``    ``reach``                                                               draw, formal size                            smtbmc yices     cover, depth 8              by hand
``dbl_formal.sby``  ``safety``                                                              slice, lean, ``PAST_HOLDS``                  abc bmc3         BMC, depth 28               ``formal``
``dbl_formal.sby``  ``deep``                                                                slice, lean, ``PAST_HOLDS``                  abc bmc3         BMC, depth 34               ``formal-deep``
``dbl_formal.sby``  ``reach_hit``, ``reach_evict``, ``reach_writeback``, ``reach_release``  slice, lean, ``REACH`` 1 to 4                abc bmc3         witness, depth 40           ``formal-deep``
``dbl_formal.sby``  ``reach_replay_hit``                                                    slice, lean, ``REACH`` = 5                   abc bmc3 -S 30   witness, depth 40           ``formal-deep``
``dbl_formal.sby``  ``induct``                                                              slice, lean, ``INDUCT``, ``BIJECTION_ONLY``  smtbmc bitwuzla  k-induction, depth 3        by hand
``dbl_formal.sby``  ``invariants``                                                          slice, lean, ``INDUCT``                      abc bmc3         BMC, depth 32               by hand
``dbl_formal.sby``  ``pdr``                                                                 slice, lean                                  abc pdr          prove                       by hand
``dbl_part.sby``    ``cut_induct``                                                          cut, ``PARTS``                               smtbmc yices     k-induction, depth 3        ``formal``
``dbl_part.sby``    ``bmc``                                                                 slice, ``PARTS``                             smtbmc bitwuzla  BMC, depth 20               ``formal-deep``
``dbl_part.sby``    ``quiet_bmc``                                                           cut, ``PARTS``, any split                    smtbmc bitwuzla  BMC, depth 14               ``formal-deep``
``dbl_part.sby``    ``free_bitmap``                                                         cut, free bitmaps                            smtbmc bitwuzla  BMC, depth 18 from step 12  ``formal-deep``
``dbl_part.sby``    ``cut_reach``                                                           cut, ``PARTS``                               smtbmc yices     cover, depth 24             by hand
``dbl_part.sby``    ``reach``                                                               slice, ``PARTS``                             smtbmc bitwuzla  cover, depth 24             by hand
``dbl_bound.sby``   ``tag``                                                                 tag stage                                    abc pdr          prove                       ``formal``
``dbl_bound.sby``   ``tag_reach``                                                           tag stage                                    smtbmc bitwuzla  cover, depth 16             by hand
``dbl_bound.sby``   ``reach``                                                               slice, M = 1                                 smtbmc bitwuzla  cover, depth 26             ``formal-deep``
``dbl_bound.sby``   ``bound``                                                               slice, M = 1, ``BOUND`` = 24                 smtbmc bitwuzla  BMC, depth 33               ``formal-deep``
``dbl_bound.sby``   ``loaded``                                                              slice, lean, M = 1, ``BOUND`` = 40           abc bmc3         BMC, depth 52               by hand
``dbl_formal.sby``  ``reach_primary_busy``                                                  slice, lean, ``REACH`` = 11                  abc bmc3         witness, depth 40           by hand
``dbl_quota.sby``   ``counts``                                                              read issue unit                              smtbmc yices     k-induction, depth 3        ``formal``
``dbl_quota.sby``   ``starve``                                                              read issue unit, invariants assumed          smtbmc yices     k-induction, depth 2        ``formal``
``dbl_quota.sby``   ``induct``                                                              read issue unit                              smtbmc yices     k-induction, depth 3        ``formal-deep``
``dbl_quota.sby``   ``prove``                                                               read issue unit                              abc pdr          prove                       by hand
``dbl_quota.sby``   ``bmc``                                                                 read issue unit                              abc bmc3         BMC, depth 14               ``formal-deep``
``dbl_quota.sby``   ``reach``                                                               read issue unit                              smtbmc yices     cover, depth 12             by hand
``dbl_wbb.sby``     ``order``                                                               reservation unit and buffer                  smtbmc yices     k-induction, depth 2        ``formal``
``dbl_wbb.sby``     ``counts``                                                              reservation unit and buffer, lists assumed   smtbmc yices     k-induction, depth 2        ``formal``
``dbl_wbb.sby``     ``bmc``                                                                 reservation unit and buffer                  abc bmc3         BMC, depth 20               ``formal``
``dbl_wbb.sby``     ``bound``                                                               reservation unit and buffer, M = 1           abc bmc3         BMC, depth 30               by hand
``dbl_wbb.sby``     ``reach``                                                               reservation unit and buffer                  smtbmc yices     cover, depth 16             by hand
==================  ======================================================================  ===========================================  ===============  ==========================  ===============

``safety`` and ``deep`` assert properties 1 to 3 and, in the reset
configuration, the checks of ``u_part`` (``a_draw_region``,
``a_install_region``, ``a_move_free``, ``a_conf_quiet`` and
``a_conf_miss``). Every task of ``dbl_part.sby`` reads the slice harness with
``PARTITION_ONLY`` = 1, which adds the partition invariants of section 5.3.
The tasks differ in what they assert and assume, as the table below gives.
The runs of ``dbl_bound.sby`` on the slice keep only the checks of
``u_bound`` and the covers ``c_replay_primary`` and ``c_give_up``, so
properties 1 to 4 add no solver work to them.

===============  =========================================================================================================  =====================================================  ======================================================================
Task             Asserted                                                                                                   Assumed                                                Removed
===============  =========================================================================================================  =====================================================  ======================================================================
``cut_induct``   ``a_draw_region``, ``a_install_region``, ``a_conf_quiet``, invariants                                      ``a_scope_split``                                      ``a_conf_miss``, ``a_scope_parts``, ``a_inv_parts``
``bmc``          ``a_draw_region``, ``a_install_region``, ``a_conf_quiet``, ``a_conf_miss``, ``a_scope_parts``, invariants                                                         ``a_scope_split``
``quiet_bmc``    ``a_conf_quiet``                                                                                           ``a_conf_miss``, ``a_scope_parts``                     invariants, ``a_draw_region``, ``a_install_region``, ``a_scope_split``
``free_bitmap``  ``a_draw_region``, ``a_install_region``                                                                    ``a_conf_quiet``                                       invariants, ``a_conf_miss``
``cut_reach``    covers of ``u_part``                                                                                       ``a_conf_miss``, ``a_scope_parts``, ``a_scope_split``
===============  =========================================================================================================  =====================================================  ======================================================================

``free_bitmap`` reads the harness without the script (``PARTS`` = 0) and
cuts the register file's bitmaps (``part_bitmap``), so any sequence of
``PART_REGIONS`` writes is allowed, also under traffic, and it checks from
step 12 on (``skip``).

5. Results
==========

5.1 CI set
----------

The CI set was last run on this RTL and harness two runs at a time
(``make -j2 formal``), beside layout and simulation runs on the shared
8-thread machine. The whole target took 714 s, and the table below gives
its lines. The times are wall-clock times and include the model build,
which is most of the time of a run on ``abc`` up to depth 28.

===================  ====================================  =====
Run                  Result                                Time
===================  ====================================  =====
``bound_tag``        Proved                                  8 s
``draw_formal``      Proved                                 29 s
``draw_layout``      Proved                                 32 s
``draw_full``        Proved                                 31 s
``part_cut_induct``  Proved                                472 s
``quota_counts``     Proved                                164 s
``quota_starve``     Proved                                  4 s
``wbb_order``        Proved                                169 s
``wbb_counts``       Proved                                  2 s
``wbb_bmc``          Bounded, depth 20, no counterexample    2 s
``formal_safety``    Bounded, depth 28, no counterexample  377 s
===================  ====================================  =====

With every run side by side (``make -j8``, as CI runs it) the target takes
as long as its longest run, ``formal_safety`` or ``part_cut_induct``. In
the runs of this release ``formal_safety`` took 92 to 446 s depending on the
load, and ``part_cut_induct`` 57 to 472 s without ``a_conf_miss``. With ``a_conf_miss`` assumed, its induction
step was still open after 4 minutes on this RTL and was stopped.
Before the bound checker was limited to the bound runs, the induction step
of ``part_cut_induct`` stayed open in four runs of 12 to 15 minutes.

5.2 Store properties 1 to 3
---------------------------

Properties 1 to 3 are bounded on the slice, not proved. The table below
gives the runs of ``dbl_formal.sby``. ``safety`` was run on this RTL. The
other runs were made under a load of about 10 to 14 on the RTL before the
miss entries and the paired maintenance cycle were merged, and were not
repeated.

======================  ====================  ========================================  ===========
Run                     Mode                  Result                                    Time
======================  ====================  ========================================  ===========
``safety``              BMC, depth 28         No counterexample                         134 to 185 s
``deep``                BMC, depth 34         No counterexample                         402 s
``safety`` to depth 40  BMC                   Passed step 35, stopped after 17 minutes
``reach_hit``           witness               ``c_hit`` at step 24                      305 s
``reach_evict``         witness               ``c_evict`` at step 27                    581 s
``reach_release``       witness               ``c_release`` at step 28                  223 s
``reach_writeback``     witness               ``c_writeback`` at step 29                226 s
``reach_replay_hit``    witness from step 30  ``c_replay_hit`` at step 30               204 s
======================  ====================  ========================================  ===========

Steps are counted from the reset cycle as step 0. ``bmc3`` checks the steps
in order, so a witness is the earliest trace to its event, written as a VCD
trace (``engine_0/trace.vcd`` of the run). The replayed hit lies too deep for
a run from step 0, so ``reach_replay_hit`` checks from step 30 (``bmc3 -S
30``), and a run from step 0 found none up to step 26. The first replayed hit
therefore lies between steps 27 and 30. The stores are live from step 13.
The CI depth of 28 (steps 0 to 27) covers the first hit and the first
eviction of a valid entry, and ``deep`` covers every event of the table.
The earlier smtbmc run of the same check to depth 20, with the wide memories
kept as arrays, took 121 s.

The induction of property 1 (``induct``) adds the invariants of the table
below, found by reading the failing steps of earlier induction runs, and
leaves properties 2 to 4 out.

==================  ====================================================================================================================================================================================================================================================================================================================================
Invariant           Statement
==================  ====================================================================================================================================================================================================================================================================================================================================
``a_inv_quiet``     Before the tag clear is done nothing is in flight, the seq counter and the mark are 0, the cleared sets are invalid and, after the metadata clear, every metadata word is 0. The pointers of the three command queues agree with their counts.
``a_inv_pend``      The pending list holds, from its head and in order, the install or invalidation whose last tag write is in the maintenance register, then that of the paired command (``pair_r``), then every install and invalidation in the execute stage, the read stage, the command queue and the decision output register, with matching busy FPTR, claim and location and consecutive seqs.
``a_inv_claim``     Claimed locations are empty and distinct, and busy FPTRs are distinct.
``a_inv_exec``      The metadata of the command in the execute stage matches its progress, and the victim or invalidated tag still names the entry until it is written.
``a_inv_engine``    The jobs of the execute stage agree with the command and its metadata, the words held by the read and execute stages equal the stored words, and invalid metadata is zero.
``a_inv_busy_tag``  A valid tag of a busy entry is the one its metadata names, the victim or invalidated location of the execute stage, or written in this cycle.
``a_inv_meta_all``  Every valid metadata word names a valid tag that points back, except an install between its metadata write and its tag write.
``a_inv_dirty``     A Set-Dirty command in flight names valid metadata that points at its location, and no older install or invalidation in flight names its entry.
``a_inv_compare``   The RAM outputs under compare equal the stored words, and the compare operands belong to the stage they serve.
``a_inv_decision``  A decision that is not stale holds a hit on a valid, non-busy tag of its address and domain, and its free ways are empty and unclaimed.
``a_inv_lock``      Every busy entry is held by a miss entry or by the decision in flight, and an unlocked candidate is not busy.
``a_inv_tracker``   Every pending command belongs to a miss entry that holds its data entry and waits for its mark, holding miss entries past the wait hold data entries that are not busy, and the AR register, read bursts and releases in flight belong, through the tracker binding, to the right miss entries.
``a_inv_replay``    A replay in the decision stage that will not be squashed belongs to an active miss entry that replays under the replay's generation.
==================  ====================================================================================================================================================================================================================================================================================================================================

An earlier form of ``a_inv_tracker`` was false on this RTL, at step 18 of a
trace from reset. A tracker leaves its wait for the read phase when its victim is
resolved (``i_resolved_valid`` of ``dbl_mshr_wait``), while its install is
still on the pending list with a busy entry. The fault lies in the
invariant, not in the RTL, and no property of the requirements fails in that
trace. The invariant now allows a pending install's tracker in any phase
until its mark arrives (``marked`` of ``dbl_mshr_ent``), and requires an
entry that is not busy only of a holding tracker whose mark has arrived. The
``invariants`` run (BMC from reset) then passed step 20 without a
counterexample and was stopped there. ``a_inv_quiet`` now also holds the
region walker and the conflict engine idle before the tag RAM clear is done,
because the induction started a walker lookup before it.

The first form of ``a_inv_pend`` for the paired maintenance cycle failed at
step 18 of the ``invariants`` run. The paired command writes its metadata at
the same edge as its tag writes, so the metadata of the second retired entry
is not yet stored in that cycle. The invariant now takes the metadata write
of the install engine for that entry.

The induction step then fails in ``a_inv_lock`` and ``a_inv_tracker`` at a
replayed waiter that becomes the primary of a tracker (``DEC_REPLAY_PRIMARY``)
whose held entry is still on the pending list, so that the entry loses its
lock. The witness task ``reach_primary_busy`` (``REACH`` = 11) asks for that
event on the slice. It found none up to step 28 and did not finish step 29
within an hour on the loaded machine, so it is not known whether the event is
reachable. If it is not, ``a_inv_tracker`` needs a bound on the phases of a
holding tracker whose entry is busy. The induction of properties 1 to 3 is
therefore still open. ``pdr`` (``abc
pdr`` on properties 1 to 4 without the invariants) ran 14 minutes without a
result. Property 2 would further need invariants that place every tag in the
set of its address under the index function and keep a second install of an
address out while a tracker for it is active, and none was written.

5.3 Partition property 4
------------------------

The draw unit proofs (``dbl_draw.sby``) hold property 4 for both candidates
at the three sizes without a depth limit. On the slice one run of
``cut_induct`` proved the property without a depth limit on the cut model of
section 2.5, for every install kind of section 3.2 and for lookups of every
partition, under the register script with a split that leaves regions to
both partitions. The
induction adds the three invariants of ``dbl_draw_check`` (section 1.3) and
those of the table below. None constrains the tag and metadata stores, the
trackers or the memory model.

=======================  ====================================================================================================================================================================================================================================================================================
Invariant                Statement
=======================  ====================================================================================================================================================================================================================================================================================
``a_inv_draw_port``      While the compare or decision stage holds an operation, the partition on the draw port is the decision stage's while it refills its candidate or the compare stage is empty, and the compare stage's otherwise.
``a_inv_candidate``      A decision with a valid candidate knows its draw, its empty flag matches the registered bitmap of its partition, and unless that bitmap is empty the candidate's region is set in it.
``a_inv_draw_head``      A valid queue head of a non-empty bitmap lies in the current bitmap of the port's partition.
``a_inv_draw_next``      As ``a_inv_draw_head`` for the word behind the head.
``a_inv_empty``          With a split that leaves both partitions regions, a decision whose draw is known and found regions is of a partition that still owns regions.
``a_inv_conf_owner``     While the conflict engine runs or holds a result, the decision stage holds an operation.
``a_inv_conf_hold``      With a split that leaves both partitions regions, while the conflict engine runs the decision is past its first cycle, is a miss that installs or a read or write hit, and its empty flag is clear and its partition owns regions.
``a_inv_conf_state``     A result is held only in the idle state, and the drain and relocation states occur only during relocation attempts.
``a_inv_conf_mask``      From the count to the select state of a conflict choice, every masked candidate's entry lies in the current bitmap of the decision's partition.
``a_inv_conf_rank``      From the pick state on, every candidate's rank is the number of masked candidates before it, the count is the number of masked candidates, and in the select state the pick is below the count.
``a_inv_conf_choice``    A held conflict choice names an entry in the current bitmap of the decision's partition.
``a_inv_script``         Up to write 2 the tag RAM clear is not done and the bitmaps hold their reset values. After write 2 partition 0 holds not B, partition 1 holds nothing or B (B once write 3 is taken) and the others nothing. ``PREADY`` is high in every access phase, and write 2 is never refused.
``a_inv_parts``          The compare and decision stages hold operations of partition 0, or of partition 1 once write 3 has been taken. Left out of ``cut_induct``.
``a_inv_quiet``          Before the tag RAM clear is done, the compare and decision stages are empty and the conflict engine is idle with no result.
=======================  ====================================================================================================================================================================================================================================================================================

The table below gives the runs of property 4 after the conflict engine fix,
made under a load of about 10 to 14.

====================================================  =======================================================================================================================================================  ============
Task                                                  Result                                                                                                                                                   Time
====================================================  =======================================================================================================================================================  ============
``formal``, ``layout``, ``full`` of ``dbl_draw.sby``  Proved                                                                                                                                                   125 to 181 s
``cut_induct``                                        Proved                                                                                                                                                   140 to 193 s
``bmc``                                               No counterexample at depth 20                                                                                                                            243 s
``quiet_bmc``                                         No counterexample at depth 14                                                                                                                            222 s
``free_bitmap``                                       No counterexample from step 12 to depth 18                                                                                                               264 s
``cut_reach``                                         Drawn install and partition-1 install at step 10, conflict choice at step 15, relocation move at step 22, no install after a relocation within 24 steps
====================================================  =======================================================================================================================================================  ============

``cut_reach`` shows that the assumptions leave drawn installs of both
partitions, conflict choices and moves in the proof. An install after a
relocation was not reached, so that kind is covered by the proof but by no
trace. The draw ``reach`` task reaches ``c_draw_take`` at step 5 and
``c_draw_next`` at step 6. A cover run on the uncut slice (``reach``), made
before the conflict engine fix of section 7, reached ``c_install_drawn`` at
step 13 and ``c_part1_regions`` at step 16, after the walk of B, so the
depth-20 ``bmc`` run covers drawn installs of partition 0 but no conflict
choice.

5.4 Response bound property 5
-----------------------------

The worst case of one request follows from the design description and the
traces of the runs below, with memory answering every handshake within M
cycles and the response port always ready. The table below gives its terms.

=======================================  =======  =============================================================
Term                                     Cycles   Source
=======================================  =======  =============================================================
Last request beat to decision            6        Pipeline table, cycles 1 to 7
Decision to AR                           6        Install and victim resolution, trace of the first request
AR handshake and two R beats             3M + 2   Memory bound, ``o_axi_rready`` low one cycle at most per beat
Second R beat to last response beat      5        Response buffer write, RAM read, prefetch and two beats
Read miss, T_m                           19 + 3M  Sum of the four terms above
Four locked draws (R7)                   8        One or two cycles per redraw
Replay to its decision (R3)              7        Admission 2, index 2, tag stage 3
One write-back entry                     3M + 5   AW, two W beats and B within M each, four cycles of upkeep
Own replay and merge of a partial Write  12       Replay 7, merge two cycles after the read, response 3
One response ahead in the buffer         2        Two beats
=======================================  =======  =============================================================

A request alone misses in at most T_m. The R7 path adds the four draws and
reads uncached, T_m + 8. A waiter on the R3 path waits for its primary's
answer, replays and misses as the new primary, 39 + 6M in all. A partial
Write replays its own slot after the fill and merges its bytes (design
description, section 7.4), 12 more on either path, so the longest path of
one request is 51 + 6M. A dirty victim waits for both write-back entries,
2(3M + 5). Every other request in the pool can hold the decision stage, a
tracker, the write-back entries and memory, and its response can go first,
which adds at most 46 + 6M cycles each. A request that shares the pool with
k others is answered within 61 + 12M + k(46 + 6M) cycles, which is 73 + 52k
at M = 1 and 385 cycles with a full pool (k = 6). The sum leaves out
relocation moves and maintenance stalls of the tag stage, and it is derived,
not proved.

The tag stage proof bounds the R7 term by four draws and makes an R3 replay
its tracker's own primary, so neither path repeats. The tracker side of R3
(the search that skips a replay's own tracker, and the squash of later
replays after a new primary) has no harness of its own and is only reached
by the slice cover run.

On the slice the first request is taken at step 7, and a pass at depth D
covers only the requests taken at step D - ``BOUND`` - 2 or earlier. A run
would have to be 82 steps deep to state the derived figure for a lone
request at M = 1. The slice runs therefore check smaller figures, which
state more for the requests they cover. The table below gives the runs at
M = 1 on this RTL, made under a load of about 10 to 14. The last three rows
are runs of the ``bound`` task with another figure or depth, made by hand.

=====================================  ==========================================================================================  ========
Task                                   Result                                                                                      Time
=====================================  ==========================================================================================  ========
``tag``                                Proved                                                                                      5 to 6 s
``tag``, ``a_tries_limit`` at 3 tries  Fails at step 11
``tag_reach``                          ``c_replay_primary`` (R3) at step 8, ``c_give_up`` (R7) at step 11                          5 s
``reach``                              Every cover reached. Loaded request at step 9, R7 at 17, all trackers busy at 18, R3 at 24  512 s
``bound``, ``BOUND`` = 24              No counterexample at depth 33, first request only                                           1,110 s
``BOUND`` = 24, depth 38               Fails at step 33 on a partial Write miss
``BOUND`` = 22                         Fails at step 30
``BOUND`` = 16                         Fails at step 24
=====================================  ==========================================================================================  ========

The failure with the try limit lowered shows that the tag stage proof is not
vacuous. The failure at ``BOUND`` = 24 and depth 38 is a partial Write miss
that waits 24 cycles for its own replay and merge, a term the derivation
holds and ``BOUND`` = 24 does not, so it is expected and not a defect. No
slice pass covers a request on the R3 or R7 path or a request taken while all
trackers are active.

The ``loaded`` task checks the same assertion on the model of section 2.2,
with the data RAMs cut and every memory in flip-flops, under ``abc bmc3``.
The watched ID is a free constant, so every request that the depth reaches
is checked, whatever the load behind it. The table below gives its runs at
M = 1, made by hand under a load of about 12 to 20.

===================================  ==========================================================================================================================  ====
Run                                  Result                                                                                                                      Time
===================================  ==========================================================================================================================  ====
``BOUND`` = 32, depth 44             Fails at step 41. The first request, a partial Write taken at step 8, is answered after 33 cycles, behind 7 later requests  37 s
``BOUND`` = 40, depth 52 (the file)  No counterexample to step 48. Step 49 did not finish in 25 minutes, and the run was stopped
===================================  ==========================================================================================================================  ====

Steps up to 48 can fail only for requests taken by step 6, and the first
request is taken at step 7 or later, so the second run states nothing. A
check of the derived figure for a full pool (385 cycles at M = 1) would need
a depth of about 400, and a check of the figure for a lone request (73
cycles) a depth of about 82. The solver did not get past step 48 on this
model, so property 5 on a loaded slice is neither proved nor bounded at a
depth that reaches a request's bound. The interface specification states no
response bound for a request, so the figure of the derivation above is the
only one checked against.

5.5 Tracker quota
-----------------

The table below gives the runs of ``dbl_quota.sby`` on ``dbl_mshr_read`` of
this RTL, with the registered reserve gaps, made through ``make`` beside
other runs on the shared machine.

==========  =========================================================  ============  =======
Task        Result                                                     Engine        Time
==========  =========================================================  ============  =======
``counts``  Proved, all but ``a_quota_no_starve``                      smtbmc yices  164 s
``starve``  Proved, ``a_quota_no_starve`` with the other five assumed  smtbmc yices  4 s
``induct``  Proved, all six assertions                                 smtbmc yices  90 s
``bmc``     Bounded, depth 14, no counterexample                       abc bmc3      631 s
==========  =========================================================  ============  =======

The induction closed once ``a_quota_rows`` was added. Without it the
induction step starts from a state in which the row that a picked entry
keeps hides every eligible read from the pick, and the unit then binds a
tracker for a partition whose flag is clear. ``a_quota_no_starve`` needs
only depth 2. A refusal in two cycles in a row requires the partition to be
below its minimum in the first, and the flags registered in that cycle admit
it in the second, given the reserve and the flags of that cycle. ``starve``
takes the other five assertions as assumptions
(``chformal -assert2assume``), which is sound because ``counts`` proves
that they hold in every reachable state. ``induct`` proves all six in one
run without assumptions and is kept in ``formal-deep`` as the check that
does not rest on that argument. On the RTL before the registered pick it
took 290 s.

Two changes were made on copies to show that the proof is not vacuous. With
the check allowing no refusal at all (``REFUSALS`` = 1), ``bmc`` fails at
step 5, so a partition below its minimum is refused while another partition
holds more than its own. With the flags after a bind of another partition
taken from the binding partition's own version, the fault of section 7, the
induction step of ``starve`` fails, while ``bmc`` finds no counterexample to
depth 14. Both copies were made on the RTL before the registered reserve
gaps and were not made again.

The ``pdr`` task gave no result in 15 minutes on the RTL before the
registered pick and was not run again. It is kept by hand.

5.6 Status
----------

The table below sums up the status of the properties on this RTL.

===  ============================================================================================================================================================================================================================================================================================================================================================================================================================================================
No.  Status
===  ============================================================================================================================================================================================================================================================================================================================================================================================================================================================
1    Bounded on the slice, depth 34 (``deep``) and 28 in the CI set (``safety``), past the first hit and the first eviction of a valid entry. No counterexample. Not proved.
2    Bounded as property 1. No counterexample. Not proved.
3    Bounded as property 1. No counterexample. Hits are reachable from step 24 and replayed hits by step 30.
4    Proved on ``dbl_repl_draw`` at the three sizes for both candidates. Proved on the slice's cut model for every install kind and lookups of every partition (``part_cut_induct``, CI set), under the register script with both partitions owning regions. Bounded on the uncut slice to depth 20, and on the cut model for any split to depth 14 and for free bitmap writes to depth 18.
V3   Proved on ``dbl_mshr_read`` at the formal size: counts, age order, rows, flags and reserve (``quota_counts``, CI set), the wait property ``a_quota_no_starve`` on those invariants (``quota_starve``, CI set), and all six in one induction (``quota_induct``, ``formal-deep``).
5    Redraw and replay terms proved on the tag stage. Bounded on the slice at M = 1 for the first request only (``BOUND`` = 24, depth 33). Under load the first request already exceeds 32 cycles (``loaded``, step 41), and no run reached the depth of a request's derived bound. Not proved, and not bounded for a loaded slice.
8.5  Proved on ``dbl_mshr_resv`` with ``dbl_mshr_wbb`` at the formal size: reservations never exceed free entries, no entry is lost, an allocation is never refused, and a freed entry goes to the oldest waiting walker operation and otherwise to the miss entry decided first (``wbb_order``, ``wbb_counts``). The wait bound fails at memory latency 1 (section 5.7).
===  ============================================================================================================================================================================================================================================================================================================================================================================================================================================================

5.7 Write-back reservation
--------------------------

The table below gives the runs of ``dbl_wbb.sby`` on ``dbl_mshr_resv`` and
``dbl_mshr_wbb`` of the reservation RTL, made beside other runs on the shared
machine. The first three were run twice through ``make``.

==========  =========================================================================================  ============  ===========
Task        Result                                                                                     Engine        Time
==========  =========================================================================================  ============  ===========
``order``   Proved, ``a_lists`` and ``a_handoff_order``                                                smtbmc yices  66 to 136 s
``counts``  Proved, all other assertions but the memory model and the bound, with ``a_lists`` assumed  smtbmc yices  2 to 4 s
``bmc``     Bounded, depth 20, no counterexample in ``a_w_after_aw`` and ``a_b_pend``                  abc bmc3      4 s
``reach``   Every cover reached, at steps 3, 4 and 6                                                   smtbmc yices  2 s
``bound``   Fails at step 29 in ``a_wait_bound``                                                       abc bmc3      52 to 88 s
==========  =========================================================================================  ============  ===========

``order`` needs ``a_lists``, which ties the two list FIFOs of the unit to the
harness record of the waiting operations. The hand-off order then follows in
the same cycle. ``counts`` needs three invariants of the harness against the
unit, ``a_seen_room``, ``a_claim_room`` and ``a_avail_waiting``, and the wait
list count that ``a_lists`` gives. ``a_w_after_aw`` and ``a_b_pend`` only
check the memory model and are bounded. The response assumption
``a_env_b`` names the buffer's own busy and issued flags besides the model,
so that the induction needs no invariant of the model.

Two changes were made on copies of the reservation unit to show that the
proofs are not vacuous, and a bounded run with the assertion in question
fails on each. With the miss list served ahead of the walker list,
``a_handoff_order`` fails at step 4. With a hand-off that ignores the claim,
``a_claim_room`` fails at step 6.

The failure of ``bound`` is a miss entry decided as a wait in the cycle after
the last waiter was handed its entry. In that cycle the count shown to the
decision is computed before the new waiter is counted, so it shows the spare
entry, and the next decision claims it. That claim runs its draws for 8
cycles, both entries then write the same address, so the second write waits
for the first, and a walker operation decided later is served first. The
waiter gets its entry 26 cycles after its decision, against a bound of 24
with ``ROUND_TRIP`` = 8 and N = 1. Two copies of the harness narrow it down.
With no walker slot, ``bound`` finds no counterexample to depth 30 (47 s).
With its own address for each entry, it finds none through step 28, and
step 29, at which the run above fails, did not finish in 6 minutes. The
interface specification now counts in ``N`` the walker operations handed an
entry before the request, which makes N = 1 here, but the bound stays 24
because ``WBB_ENTRIES`` is 2, so the failure stands. No run
checked a waiter with more than one operation ahead, because its bound lies
beyond depth 30.

6. Simulation Versions
======================

``dv/tb/dbl_props.sv`` holds the properties as concurrent assertions in
module ``dbl_props``, bound into ``dbl_top`` with a ``bind`` statement at the
end of the file. It keeps its own copies of the tag and metadata stores,
written from the maintenance port and the metadata write of the install
engine and zeroed in reset, so it needs no path into the RAM wrappers. The
table below gives its assertions and the sizes at which they check.

======================  ======  =================================================================================================================================================
Assertion               Size    Check
======================  ======  =================================================================================================================================================
``a_tag_to_meta``       formal  As property 1, over all 24 locations every cycle.
``a_meta_to_tag``       formal  As property 1, over all 16 entries every cycle.
``a_one_tag``           formal  As property 2, over all 276 pairs of locations.
``a_hit_pointers``      all     On every hit, the way of ``hit_loc`` is below 3, the metadata of ``hit_fptr`` points at ``hit_loc`` and the tag names ``hit_fptr``.
``a_access_bijection``  all     On every data read or write, the entry's metadata is valid and names a valid tag that names the entry and holds the request's domain and address.
``a_hit_domain``        all     On every hit, the tag holds the request's domain and address.
``a_draw_region``       all     As ``a_draw_region`` of the slice harness, whenever a victim draw is taken.
``a_install_region``    all     As ``a_install_region`` of the slice harness, on every install that fires, conflict choices included.
``a_move_free``         all     As ``a_move_free`` of the slice harness.
``a_conf_miss``         all     While the conflict engine is busy, the decision is not a hit.
``a_trk_reserve``       all     As ``a_quota_reserve``, on ``dbl_mshr_read`` of the slice.
``a_trk_no_starve``     all     As ``a_quota_no_starve``, on ``dbl_mshr_read`` of the slice.
``a_answer_id``         all     While a request of an ID is open, a response of that ID ends within ``RESPONSE_BOUND`` cycles in which the response channel could move.
``a_answer_gap``        all     While a request is open, a response ends within ``RESPONSE_BOUND`` cycles in which the response channel could move.
======================  ======  =================================================================================================================================================

The store scans are left out at the layout and full sizes, where a store has
thousands of words. The testbench reuses request IDs, so ``a_answer_id``
bounds the time between answers of one ID rather than each request's wait.
``RESPONSE_BOUND`` is 131,072 at every size. At most 64 pooled requests are
ahead of any request, and each holds it for less than 2,048 cycles at the
slowest memory the tests configure (400 cycles per round trip). That covers a
wait for a write-back entry of 3 x (405 + 16) cycles, the bound of the
interface specification, section 8.5, with its write latency, and the read
after it.

The conflict engine carries its own assertions in the RTL, ``a_conf_quiet``,
``a_conf_known`` and ``a_choice_region`` of ``dbl_tag`` and
``a_choice_region`` of ``dbl_tag_conf``. They are compiled out of the formal
runs and checked in simulation only. ``dbl_repl_draw`` asserts the rank range
and the queue fill, but not the agreement of its region counts with the
bitmaps, and no assertion checks ``o_draw_next_fptr`` at the unit output.

``dbl_props`` was run with the testbench, built for the formal size with the
simulator, in all 81 formal-size entries of ``dv/tests/tests.list``. No
assertion of ``dbl_props`` failed. The layout-size and full-size entries were
not run with it.

7. Findings
===========

The partition runs found two faults of the conflict engine on the RTL before
the fix. Both are fixed in ``dbl_tag`` and ``dbl_tag_conf``, and the bounded
runs of section 5.3 pass after the fix.

``free_bitmap`` failed at step 15. A conflict choice used a region that left
its partition after the engine had formed its candidate mask, and the choice
fired later and evicted an entry of that region, against the interface
specification, section 8.4. The engine now withdraws a held choice whose
region has left the partition and holds the decision on the lost choice,
and ``a_choice_region`` checks the choice in simulation.

``quiet_bmc`` failed at step 11 with an empty partition 1. The engine
started on the empty flag of another partition, copied while the draw port
still served the operation before, and outlived the uncached decision that
fired once the flag showed the empty bitmap. The engine now starts only once
the decision has its own draw (``a_conf_known``), and the decision does not
fire while the engine runs (``a_conf_quiet``).

On the read issue unit before the bind-aware flags, ``quota_prove`` failed at
step 5 and ``quota_bmc`` at step 10 in ``a_quota_no_starve``. A partition
with a minimum and maximum of 1 whose tracker had just been freed was
refused while reads of other partitions bound in every cycle, because after
a bind the unit used the flags computed for a bind of the partition itself.
The unit now registers flags for the binding partition and for the others
after a bind from below or above the binding partition's minimum, and the
wait property is proved on it (section 5.5).

The wait bound of the write-back reservation fails on the reservation RTL
(section 5.7). A walker operation decided after a waiting miss entry is
served ahead of it, as the interface specification, section 8.5, requires,
but the bound of that section counts only the operations decided before the
request. The same trace shows a miss entry losing the spare entry to a
decision made a cycle after its own, because the count shown to the decision
does not yet hold the new waiter. Without walker operations no run to depth
30 exceeded the bound, so the bound must count the walker operations that
can still arrive, or the walker operations must be limited while a request
waits.

The induction invariant ``a_inv_tracker`` of the store harness is false on
this RTL (section 5.2). The fault lies in the invariant, not in the RTL. No
other assertion of properties 1 to 4 failed in any run on this RTL. The
failures of ``a_answer_bound`` at figures below the derived bound are
expected (section 5.4), and the simulation runs of section 6 raised no
assertion of ``dbl_props``.

8. Not Run or Not Proved
========================

The following was not run or not proved:

* Properties 1 to 3 are bounded only. The induction fails in ``a_inv_lock``
  and ``a_inv_tracker`` (section 5.2), property 2 lacks the invariants it
  needs, and ``abc pdr`` gave no result.
* Property 4 on the slice is proved only for splits that leave both
  partitions regions (``a_scope_split``). Splits with an empty partition and writes
  of ``PART_REGIONS`` under traffic are bounded only. An install after a
  relocation was not reached by any trace, and the slice makes no relocation
  without a write of ``MODE``.
* Property 5 is not proved for a loaded slice, and no run reached the depth
  of a loaded request's bound (section 5.4). No slice pass covers a request on
  the R3 or R7 path. No run was made with M above 1. The tracker side of R3
  has no harness. The interface specification states no response bound.
* The wait bound of the write-back reservation fails at memory latency 1
  and was checked only to depth 30, which covers a waiter with at most one
  operation ahead (section 5.7). Its harness does not include the decision
  stage, admission or the replay path, whose timing it assumes.
* The store invariants of section 5.2 were carried over to the miss entries
  and to the paired maintenance cycle, in which ``pair_r`` of the install
  engine holds the tag writes of a second command and the tag stage retires
  two pending entries. On this RTL the ``invariants`` run passed step 20
  without a counterexample and was stopped there. The ``induct`` and ``pdr``
  runs were not repeated.
* The permutation of ``dbl_perm`` is not checked by these harnesses.
* The RTL's own assertions take part in no formal run.
* ``dbl_props`` was not run at the layout and full sizes.