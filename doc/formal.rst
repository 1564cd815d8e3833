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
as one flag. The harnesses read internal state by hierarchical reference, so
a renamed register of the tag stage, the install engine or the trackers
breaks their elaboration.

1.1 Slice environment
---------------------

The slice harness drives the ports as given in the table below.

==================  ==========================================================================
Port group          Drive
==================  ==========================================================================
Reset               Low in the first cycle only, from a register with an initial value of 0.
APB                 One write of 1 to ``0x058`` (key commit) right after reset, then idle. Without ``PARTS`` the reset configuration stays: every domain in partition 0, whose bitmap holds all 16 regions. With ``PARTS`` three more writes follow (table of section 1.5).
Requests            Free valid, opcode, byte enables and last. Address bits 1:0 and domain bit 0 are free, all other bits are 0. The ID is a count of finished requests, so IDs are unique. Write data is 0.
Responses           ``i_rsp_ready`` free, or 1 when ``MEM_LATENCY`` is set.
AXI read            In-order model of depth 4. ``i_axi_arready`` and ``i_axi_rvalid`` free while there is room or data, ``RRESP`` free, ``RDATA`` 0, ``RLAST`` on the second beat.
AXI write           In-order model of depth 4. ``AWREADY``, ``WREADY`` free. ``BVALID`` free once a burst has both its address and its last data beat, ``BRESP`` free.
==================  ==========================================================================

When ``MEM_LATENCY`` is M (1 or more), every memory ready and valid above
is raised no later than M cycles after the model has room or data for it, and
a raised ``RVALID`` or ``BVALID`` holds until it is taken. With M = 1 memory
answers at once. With ``MEM_LATENCY`` = 0 they stay free, and a raised valid
may drop before it is taken.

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
harness reads the tag words (``u_tag.u_ram``) and the four metadata banks of
four entries per word (``u_repl.g_bank``) by hierarchical reference.

The index function is free but fixed. The harness takes the table from its
input in the reset cycle and holds it in a register for the rest of the
trace, so the solver chooses any table and no assumption is needed. The
watched ID and the bitmap of partition 1 are held the same way. Keys are
loaded once and never change, so one address and domain always map to the
same two sets. The generator in ``dbl_repl_draw`` reads the same table with
its counter, so the draws are eight free words that repeat. The permutation
itself is not checked here.

For the SMT runs every memory narrower than 200 bits is mapped to
flip-flops after ``prep`` (``memory_map``). Without this, the pending list
of ``dbl_tag``, written on ``fire`` and read back into ``fire``, appears to
the SMT back end as a combinational loop through the memory cell. The runs
on ``abc`` map every memory, so that a counterexample names the initial
words of the wide RAMs and can be replayed as a trace.

1.3 Busy entries
----------------

Properties 1 and 2 skip busy entries. An entry is busy while the pending list
of ``dbl_tag`` holds it as the evicted or removed entry (``pend_valid_r``,
``pend_q[].busy``). A release is not on the pending list and needs no term of
its own, because it writes the tag invalid in the cycle it clears the
metadata, and the two stores change at the same clock edge. The earlier
harness also counted an entry under release as busy and skipped the tag
location written by the maintenance port in the current cycle. Both terms
covered the cycles between a release's metadata clear and its tag write,
which no longer exist, and both have been removed.

1.4 Draw harness and partition checker
--------------------------------------

The draw unit presents two candidates, the queue head (``o_draw_*``) and the
word behind it (``o_draw_next_*``). Property 4 is asserted for both. The draw
harness also asserts three invariants of the unit that the induction needs:
the queue fill never exceeds four words (``a_gen_fill``), every queued rank is
below its region count for every count from 1 to 16 (``a_rank_range``), and
the registered region counts and the counts of set bits below each region
agree with the registered bitmaps (``a_region_counts``). The unit asserts the
first two itself, but only in simulation.

On the slice, property 4 is held in ``formal/dbl_formal_part.sv`` (module
``dbl_formal_part``), of which the slice harness has one instance. Every
install names the entry it evicts in its install command (``dec_fptr`` of
``dbl_tag``), and the checker asserts that this entry lies in a region of the
request's partition. The table below gives that entry for every kind of
install.

===================================  ===================================================================
Install                              Evicted entry
===================================  ===================================================================
Drawn victim of a Read or Write      The registered candidate of the decision (``d_cand_fptr_r``).
Drawn victim of a Stash              As for a Write, because a Stash installs exactly as a Write does.
Drawn victim after a relocation      The registered candidate, drawn after the move into the way left.
Conflict choice                      The entry of the picked tag (``pick_fptr_r`` of ``dbl_tag_conf``).
Relocation move                      None. The tag keeps its entry and moves to an empty way.
===================================  ===================================================================

A move is checked on its own by ``a_move_free``, which asserts that the way a
move is taken to holds no valid tag, so that no line is dropped.

1.5 Slice harness parameters
----------------------------

The slice harness takes the parameters of the table below.

==================  =======  ====================================================================
Parameter           Default  Effect
==================  =======  ====================================================================
``MEM_LATENCY``     0        Memory answer bound M in cycles, 0 for free memory. Adds ``a_answer_bound`` when set.
``BOUND``           40       Response bound of ``a_answer_bound`` in cycles.
``PARTS``           0        Register script with two partitions.
``INDUCT``          0        Adds the induction invariants of section 3.3.
``BIJECTION_ONLY``  0        Asserts property 1 only (with the invariants).
``PARTITION_ONLY``  0        Asserts property 4 only, with the invariants of section 3.4.
``REACH``           0        Event n of the cover table (1 to 10) asserted never to happen, for witness runs.
``PAST_HOLDS``      0        Assumes that properties 1 to 3 held in the previous cycle (section 3.1).
``PARTITION_ONLY``  0        Asserts property 4 and the conflict engine checks only, with the invariants of section 3.4.
==================  =======  ====================================================================

With ``PARTS`` set the script writes the registers of the table below, one
write every two cycles, right after the key commit. The bitmap B is a free
constant of the trace (``i_part1_regions``), so the solver picks every split
of the 16 regions, including an empty partition.

=====  ===========================  ==========
Order  Register                     Value
=====  ===========================  ==========
1      ``KEY_COMMIT`` (0x058)       1
2      ``PART_REGIONS[0]`` (0x100)  not B
3      ``PART_REGIONS[1]`` (0x110)  B
4      ``DOMAIN_PART[1]`` (0x404)   1
=====  ===========================  ==========

Write 2 removes B from partition 0, and the walker then holds B until it has
walked it, which starts only after the RAM clear. Write 3 is refused with
``PSLVERR`` while B waits or is walked, so the script repeats it until it is
taken, and domain 1 moves to partition 1 only after that. Partition 1 thus
gains its regions under traffic. Regions leave a partition only in write 2,
which ends before the tag RAM clear does.

1.6 Model reduction
-------------------

Most of the slice's state reaches no check. A cone-of-influence count taken
bit by bit on the netlist after ``prep``, with memories counted by column,
finds 10,201 of the 58,367 state bits in the cone of the assertions,
assumptions and covers. The total holds 15,987 flip-flop bits and 42,380
bits in the 17 memories of 200 bits or wider. The rest is payload: the data banks, the line and
hold buffers, the request pool, the write-back RAM and all but four columns
of the response buffers.

The runs keep the cone by the two means of the table below. Both are sound
for safety properties, and the first loses nothing for this RTL.

================================  ==============================================================================
Means                             Effect
================================  ==============================================================================
Cut points (task tag ``lean``)    The read ports of 13 RAMs become free inputs: the eight data banks, the line buffer (``bank_line_r``), the hold buffer, the two pool RAMs and the write-back RAM. None of their bits is in the cone of a check. The model keeps 13,643 flip-flop bits and 25,352 memory bits.
Structural hashing in ``abc``     ``abc`` keeps only the cone of its outputs when it reads the AIG. Of the cut model 10,309 latches remain.
================================  ==============================================================================

A cone cut at cell level (``select %ci*``) removes nothing, because every
RAM word and most pipeline registers mix payload and control bits. A cut
at bit level in Yosys (every memory mapped, every cell and net split before
``select %ci*``) leaves 10,373 flip-flop bits, but takes 85 to 170 s to
build and makes each SMT step about twice as slow under the same load,
because the split model has 2.6 times as many terms. It is not used. No field was
narrowed to a constant.

2. Properties
=============

The table below lists the assertions. The first column gives the number of
the requirement.

===  ========================  =============================================================================
No.  Assertion                 Expression
===  ========================  =============================================================================
1    ``a_tag_to_meta``         Every valid tag whose entry is not busy names a valid metadata word whose RPTR is the tag's own location.
1    ``a_meta_to_tag``         Every valid metadata word whose entry is not busy has an RPTR with a way below 3, and the tag there is valid and names the entry.
2    ``a_one_tag``             No two valid tags whose entries are not busy hold the same address and domain.
3    ``a_hit_domain``          When the decision fires a read, write or Clean-Invalidate hit, the tag at ``hit_loc`` is valid, holds the request's domain and address and names ``hit_fptr``, and the metadata of ``hit_fptr`` is valid and points at ``hit_loc``.
4    ``a_draw_region``         When the partition's bitmap is not empty, the region of the drawn entry is set in the current bitmap of the request's partition. The draw harness checks the queue head (``o_draw_fptr``) of ``i_draw_part`` in every cycle with ``o_draw_valid``, the slice harness the registered candidate in every cycle in which a victim draw is taken (``draw_try``).
4    ``a_draw_next_region``    As ``a_draw_region`` for ``o_draw_next_fptr`` in every cycle with ``o_draw_next_valid`` (draw harness only).
4    ``a_install_region``      When the decision fires an install, the region of the entry it evicts (``d_cand_fptr_r``) is set in the current bitmap of the request's partition (slice harness only).
5    ``a_answer_bound``        The request whose ID equals a free constant is answered (last response beat taken) fewer than ``BOUND`` cycles after its last request beat is taken, with memory answering within ``MEM_LATENCY`` cycles and the response port always ready. Placed in the checker ``dbl_formal_bound`` (section 3.5).
4    ``a_install_region``      When the decision fires an install, the region of the entry it evicts (``dec_fptr``, section 1.4) is set in the current bitmap of the request's partition (slice harness only).
4    ``a_move_free``           When the install engine takes a relocation move, the target way holds no valid tag (slice harness, without ``PARTITION_ONLY``).
5    ``a_answer_bound``        The request whose ID equals a free constant is answered (last response beat taken) fewer than ``BOUND`` cycles after its last request beat is taken, with memory answering within ``MEM_LATENCY`` cycles and the response port always ready.
===  ========================  =============================================================================

Properties 1 to 3 and ``a_move_free`` are checked once both RAM clears are
done. In the slice harness property 4 sees two partitions only with ``PARTS``
set, and otherwise the reset bitmap, which holds every region. Without a
write of ``MODE`` the slice makes no relocation, so ``a_move_free`` is checked
on the slice only in simulation (section 4).

The slice harness also carries the cover statements of the table below,
which measure how far a run gets. The draw harness covers a take of the head
(``c_draw_take``) and a take with a valid second word (``c_draw_next``).

=====  ===============================  ======================================================================
No.    Cover                            Event
=====  ===============================  ======================================================================
1      ``c_hit``                        A hit fires.
2      ``c_evict``                      An install evicts a valid entry.
3      ``c_writeback``                  A write-back address is taken on AW.
4      ``c_release``                    A release completes.
5      ``c_replay_hit``                 A replayed waiter hits.
6      ``c_answer``                     A response ends.
7      ``c_install``                    An install or invalidation retires.
8      ``c_replay_primary``             A replayed waiter misses and becomes the primary of its tracker (the R3 path).
9      ``c_give_up``                    A miss is served uncached after four locked draws (the R7 path).
10     ``c_part1_install``              An install of partition 1 fires (``PARTS`` only).
11     ``c_watch_answer``               The watched request of ``dbl_formal_bound`` is answered.
12     ``c_watch_loaded``               The watched request is taken while two or more other requests are open.
13     ``c_watch_trackers_full``        The watched request is taken while all four trackers are active.
14     ``c_watch_replay_primary``       The watched request misses on replay and becomes its tracker's primary.
15     ``c_watch_give_up``              The watched request is served uncached after four locked draws.
=====  ===============================  ======================================================================

With ``REACH`` = n the harness also asserts that event n of this table
never happens (``a_reach``), so the counterexample of a
bounded run is a trace to the event (section 3.2).
=======================  ======================================================================
Cover                    Event
=======================  ======================================================================
``c_answer``             A response ends.
``c_install``            An install or invalidation retires.
``c_part1_install``      An install of partition 1 fires (``PARTS`` only).
``c_part1_regions``      Partition 1 holds a region (``PARTS`` only).
``c_install_drawn``      An install of a drawn victim fires.
``c_install_choice``     A conflict choice fires.
``c_install_relocated``  An install fires after a relocation.
``c_move``               The install engine takes a relocation move.
``c_hit``                A hit fires.
``c_evict``              An install evicts a valid entry.
``c_writeback``          A write-back address is taken on AW.
``c_release``            A release completes.
``c_replay_hit``         A replayed waiter hits.
``c_replay_primary``     A replayed waiter misses and becomes the primary of its tracker (the R3 path).
``c_give_up``            A miss is served uncached after four locked draws (the R7 path).
=======================  ======================================================================

3. Results
==========

3.1 Runs
--------

``make formal`` runs the CI set of the table below and ``make formal-deep``
the longer runs (recipe in ``formal/formal.mk``, output in
``build/formal``). Every run is a make target of its own
(``formal-<run>``), so ``make -j`` runs them side by side. The slice runs
were made on this RTL, at most two solver processes at a time, on the
shared 8-thread machine under a load of 10 to 12. The times are wall-clock
times and include the model build, which takes 1.5 to 2 minutes for a run
on ``abc`` and is most of its time up to depth 28.

===========================  ====================  ===============  =============  ===========================  =====
Run                          Harness               Engine           Mode           Result                       Time
===========================  ====================  ===============  =============  ===========================  =====
``draw_formal``              draw, formal size     smtbmc yices     k-induction    proved                       34 s
``draw_layout``              draw, layout size     smtbmc yices     k-induction    proved                       35 s
``draw_full``                draw, full size       smtbmc yices     k-induction    proved                       35 s
``formal_safety``            slice                 abc bmc3         BMC, depth 28  no counterexample            101 s
``bound_tag``                tag stage             abc pdr          PDR            proved                       6 s
``formal_deep``              slice                 abc bmc3         BMC, depth 34  no counterexample            402 s
``formal_reach_hit``         slice, ``REACH`` = 1  abc bmc3         witness        ``c_hit`` at step 24         305 s
``formal_reach_evict``       slice, ``REACH`` = 2  abc bmc3         witness        ``c_evict`` at step 27       581 s
``formal_reach_writeback``   slice, ``REACH`` = 3  abc bmc3         witness        ``c_writeback`` at step 29   226 s
``formal_reach_release``     slice, ``REACH`` = 4  abc bmc3         witness        ``c_release`` at step 28     223 s
``formal_reach_replay_hit``  slice, ``REACH`` = 5  abc bmc3 -S 30   witness        ``c_replay_hit`` at step 30  204 s
``bound_reach``              slice, M = 1          smtbmc bitwuzla  cover          every cover by step 26       512 s
``bound_bound``              slice, M = 1          smtbmc bitwuzla  BMC, depth 33  no counterexample            1110 s
===========================  ====================  ===============  =============  ===========================  =====

The first five rows are the CI set, which takes about two minutes with
``make -j``. The draw and bound rows come from the earlier round and were
not rerun here. ``formal_safety`` and ``formal_deep`` run with
``PAST_HOLDS`` = 1, which assumes that properties 1 to 3 held in the
previous cycle. A first counterexample satisfies that assumption in every
cycle, so a bounded pass means the same, but ``abc`` no longer searches
traces that have already broken a store property. With it the 28 steps of
``formal_safety`` take 11 s in the engine. Without it the same check
reached step 21 after two minutes in the engine, and step 22 did not finish
in the five minutes that followed. The witness runs of section 3.2 run
under the same assumption and show that it leaves hits, evictions,
releases, write-backs and replayed hits reachable. A run of the same check
to depth 40 passed step 35 after 17 minutes and was stopped.
``make formal`` runs the checks of the table below (recipe in
``formal/formal.mk``, output in ``build/formal/formal``). The runs were made
with ``FORMAL_TIMEOUT=900`` instead of the default 3,600 s per run, one run at
a time, so no more than two solver processes ran at once. The times are
wall-clock times on the shared 8-thread build machine under a load of about
nine. The five runs then in the table took 258 s together.

===================  ==================  ======================  ===============  ===================  ======
Run                  Harness             Engine                  Mode             Result               Time
===================  ==================  ======================  ===============  ===================  ======
``draw_formal``      draw, formal size   smtbmc yices            k-induction      proved               140 s
``draw_layout``      draw, layout size   smtbmc yices            k-induction      proved               150 s
``draw_full``        draw, full size     smtbmc yices            k-induction      proved               181 s
``formal_safety``    slice               smtbmc bitwuzla         BMC, depth 20    no counterexample    82 s
``formal_bound``     slice, prompt       smtbmc bitwuzla         BMC, depth 20    no counterexample    72 s
``part_cut_induct``  slice, cut          smtbmc yices            k-induction      proved               95 s
===================  ==================  ======================  ===============  ===================  ======

The three draw rows and ``part_cut_induct`` were measured again on this RTL,
two runs at a time under a load of about 12 (section 3.4).

The draw proofs pass by k-induction with a depth limit of 8. Both draw
assertions are reachable: the ``reach`` task of ``formal/dbl_draw.sby``
(cover mode, formal size, not in ``make formal``) reaches ``c_draw_take`` at
step 5 and ``c_draw_next`` at step 6 in 3 s.

Before this round ``formal_safety`` ran on ``smtbmc`` to depth 20 with
every memory of 200 bits or wider kept as an array. On this RTL that run
passed in 121 s under a load of about one and in 158 s under a load of
ten. Its steps took 2 to 3 s up to step 12 and grew to 8 s at step 18 and
24 s at step 19. With the cut points and ``abc bmc3`` the same 20 steps
took 2.6 s in the engine and 144 s in all, most of it building the AIG.
``formal_safety`` now spends 17 s reading the design, 17 s preparing it,
55 s building the AIG and 11 s in ``abc``.

The ``bound_tag`` run comes from ``formal/dbl_bound.sby`` and was timed on
its own (section 3.5).

3.2 Reach of the bounded runs
-----------------------------

A witness run sets ``REACH`` to the number of an event of the cover table,
removes every other assertion and runs ``abc bmc3`` to depth 40 with
``expect fail``. The counterexample is the earliest trace to the event,
because ``bmc3`` checks the steps in order, and it is written as a VCD
trace (``engine_0/trace.vcd`` in the run's folder). The replayed hit lies
too deep for that, so ``formal_reach_replay_hit`` checks from step 30 on
(``bmc3 -S 30``). The table below gives the first step of each event,
counted from the reset cycle as step 0, and the run's wall time.

================  ==========  ========================================================================================================================================================
Cover             First step  Run
================  ==========  ========================================================================================================================================================
``c_hit``         24          ``formal_reach_hit``, 305 s
``c_evict``       27          ``formal_reach_evict``, 581 s
``c_release``     28          ``formal_reach_release``, 223 s
``c_writeback``   29          ``formal_reach_writeback``, 226 s
``c_replay_hit``  27 to 30    ``formal_reach_replay_hit``, 204 s. Reached at step 30. An earlier run from step 0 found none up to step 26 and did not finish step 27 in eight minutes.
================  ==========  ========================================================================================================================================================

The stores are live from step 13, when both RAM clears are done. The
CI run of depth 28 (steps 0 to 27) therefore covers the first hit and the
first eviction of a valid entry, and ``formal_deep`` covers every event
of the table. The ``reach`` task (cover mode on ``smtbmc``, every cover)
was run once on this RTL, before the cut points, and stopped after ten
minutes in step 17. It had reached ``c_answer`` at step 17 after 39 s and
``c_give_up`` (the R7 path) at step 17 after five minutes. It is kept but
gives none of the figures above.

3.3 Induction of the slice invariants
-------------------------------------

The ``induct`` task of ``formal/dbl_formal.sby`` reads the slice harness with
``INDUCT`` = 1, which adds the strengthening invariants of the table below,
and runs k-induction. ``BIJECTION_ONLY`` = 1 leaves properties 2 to 4 out of
the induction, so that property 1 and the invariants can be taken on alone.
The ``invariants`` task checks the same harness by BMC with every property.
Neither task is in ``make formal`` or ``make formal-deep``.

=====================  ============================================================================
Invariant              Statement
=====================  ============================================================================
``a_inv_quiet``        Before the tag clear is done, nothing is in flight (pending list, decision and command registers, command queues, install engine, trackers, releases, read path, marks, memory model), the seq counter and the mark are 0, the cleared sets are invalid and, after the metadata clear, every metadata word is 0. The pointers of the three command queues always agree with their counts, and the metadata clear runs once.
``a_inv_pend``         From its head, the pending list holds the install or invalidation whose last tag write is in the maintenance register, then in order every install and invalidation in the execute stage (not yet retired), the read stage, the command queue and the decision output register, with matching busy FPTR, claim and location. Their seqs are consecutive and end at the last issued seq. Decision commands are never releases, and the queue pointers agree with the count.
``a_inv_claim``        Claimed locations are empty and distinct, and busy FPTRs are distinct.
``a_inv_exec``         The metadata of the command in the execute stage matches its progress, and the victim or invalidated tag still names the entry until it is written.
``a_inv_engine``       The jobs of the execute stage agree with the command kind and its metadata, the words held by the read and execute stages equal the stored words, the maintenance register is well formed and invalid metadata is zero.
``a_inv_busy_tag``     A valid tag of a busy entry is the one its metadata names, the victim or invalidated location of the execute stage, or written in this cycle.
``a_inv_meta_all``     Every valid metadata word names a valid tag that points back, except an install between its metadata write and its tag write.
``a_inv_dirty``        A Set-Dirty command in flight names valid metadata that points at its location, and no older install or invalidation in flight names its entry.
``a_inv_compare``      The RAM outputs under compare equal the stored words, and the compare operands belong to the stage they serve.
``a_inv_decision``     A decision that is not stale holds a hit on a valid, non-busy tag of its address and domain, and its free ways are empty and unclaimed.
``a_inv_lock``         Every busy entry is held by a tracker or by the decision in flight, and an unlocked candidate is not busy.
``a_inv_tracker``      Every pending command belongs to a tracker that holds its entry and waits for its mark, and the mark has not passed its seq. Holding trackers past the wait hold entries that are not busy, and no two hold one entry. A decision in flight allocates a free tracker, or names an active one (in replay for a replay outcome). Marks in flight come before every pending seq, and neither they nor the mark pass the last issued seq. The AR register, the read bursts of the memory model and the read beat register belong to trackers waiting for read data, with at most one burst per tracker and none behind its last beat. Releases in flight name entries that are not busy and match the release register of the trackers.
``a_inv_replay``       A replay in the decision stage that will not be squashed belongs to an active tracker that replays under the replay's generation, with no replay-primary decision for it in flight.
=====================  ============================================================================

The induction step was run on its own with ``yosys-smtbmc -i -t 3`` on the
model of the ``induct`` task, one solver process for about one minute per run.
It fails. Every failing step was read from its trace, and by the RTL each
one started from a state that reset cannot reach, such as an AXI read burst
held for a tracker that is not reading, or a command queue whose pointers
disagree with its count. Twenty-two such runs produced the invariants of the table. With
them, the install engine, the pending list, the tag RAM outputs and the
decision registers no longer appear in failing steps. The last run fails in
``a_inv_tracker``: its first state holds a replay decision for a tracker
that is reading rather than waiting to replay. Ruling that out needs
invariants on replays in flight through admission, the index stages and the
tag stage, against the generation and phase of their trackers, and none was
written. No failing step has named property 1 itself, but it is not
proved.

``a_inv_replay`` is the invariant that the last failing step of the earlier
RTL called for. On this RTL the induction step of the ``induct`` model
(``yosys-smtbmc -i -t 3``, bitwuzla, 30 s) still fails in
``a_inv_tracker``, from another state. ``a_inv_replay`` holds in every
step of it.

The ``invariants`` task, now on ``abc bmc3`` to depth 32, shows why. It
fails in ``a_inv_tracker`` at step 18 of a trace from reset (169 s). A
tracker leaves its wait for the read phase when its victim is resolved
(``i_resolved_valid`` of ``dbl_mshr_wait``), before the mark of its
install arrives, while the install is still on the pending list. The
clause that a holding tracker past its wait holds no busy entry is
therefore false on this RTL, and the clause that every pending install
belongs to a waiting tracker has the same gap. Both must allow a tracker
whose victim is resolved and whose install's seq the mark has not yet
passed, and that was not written. No property of the requirements fails
in that trace.
The induction of property 1 is not closed.

The ``pdr`` task (``abc pdr`` on properties 1 to 4, without the
invariants) was run on this RTL on the bit-level cone of section 1.6 and
stopped after 14 minutes, with ``abc`` cycling through the outputs at
frames 13 to 19 and no result.

One induction run with properties 2 to 4 included failed in ``a_one_tag``.
Property 2 needs invariants that place every tag in
the set of its address under the index function and that keep a second
install of an address out while a tracker for it is active, and none of them
was written.

3.4 Proof of the partition property
-----------------------------------

The runs of property 4 on the slice are the tasks of ``formal/dbl_part.sby``.
Except ``free_bitmap``, every task reads the slice harness with ``PARTS`` = 1
and ``PARTITION_ONLY`` = 1, which asserts ``a_draw_region``,
``a_install_region``, ``a_conf_quiet`` (the decision does not fire while the
conflict engine runs) and ``a_conf_miss`` (the engine's operation stays a
miss) of the checker, with the strengthening invariants of the table below. No invariant constrains the tag
and metadata stores, the trackers or the memory model.

=========================  ============================================================================
Invariant                  Statement
=========================  ============================================================================
``a_inv_gen_fill``         The draw queue holds at most four words.
``a_inv_rank_range``       Every queued rank is below its region count, for every count from 1 to 16.
``a_inv_region_counts``    The registered region counts and the counts of set bits below each region agree with the registered bitmaps of the draw unit.
``a_inv_draw_port``        While the compare or decision stage holds an operation, the partition on the draw port is the decision stage's while it refills its candidate or the compare stage is empty, and the compare stage's otherwise.
``a_inv_candidate``        A decision with a valid candidate knows its draw, its empty flag matches the registered bitmap of its partition, and unless that bitmap is empty the candidate's region is set in it.
``a_inv_draw_head``        A valid queue head of a non-empty bitmap lies in the current bitmap of the port's partition.
``a_inv_draw_next``        As ``a_inv_draw_head`` for the word behind the head.
``a_inv_conf_owner``       While the conflict engine runs or holds a result, the decision stage holds an operation.
``a_inv_conf_hold``        With a split that leaves both partitions regions, while the conflict engine runs the decision is past its first cycle, is a miss that installs, and its empty flag is clear and its partition owns regions.
``a_inv_conf_state``       A result is held only in the idle state, and the drain and relocation states occur only during relocation attempts.
``a_inv_conf_mask``        From the count to the select state of a conflict choice, every masked candidate's entry lies in the current bitmap of the decision's partition.
``a_inv_conf_rank``        From the pick state on, every candidate's rank is the number of masked candidates before it, the count is the number of masked candidates, and in the select state the pick is below the count.
``a_inv_conf_choice``      A held conflict choice names an entry in the current bitmap of the decision's partition.
``a_inv_script``           Up to write 2 of the script, the set counter of the tag RAM clear equals twice the number of writes done plus one in an access phase, so the clear is not done, and the bitmaps hold their reset values. After write 2, partition 0 holds not B, partition 1 holds nothing or B (B once write 3 has been taken) and the others nothing. ``PREADY`` is high in every access phase, and write 2 is never refused.
``a_inv_parts``            The compare and decision stages hold operations of partition 0, or of partition 1 once write 3 has been taken.
``a_inv_quiet``            Before the tag RAM clear is done, the compare and decision stages are empty and the conflict engine is idle with no result.
=========================  ============================================================================

The unbounded proof (``cut_induct``) is made on a cut model. Cut points
(``formal/cut.ys``, ``cutpoint``) replace the signals of the table below by
inputs that are free in every cycle, and logic that then drives no property
is removed. A cut only adds behaviour, so a pass of the cut model holds for
the slice. The tag stage (lookup control, compare, decision, pending list,
conflict engine and the clear counter of the tag RAM), the draw unit without
its generator, the register file and the register script are kept exact.

==============================================================  =======================================================
Cut signals                                                     Replaced unit output
==============================================================  =======================================================
``idx_valid``, ``idx_req``, ``idx_set``                         Lookups from the index unit, any request and sets.
``reloc_idx_ready``, ``reloc_set_valid``, ``reloc_set``         Relocation index of the other skew.
``lock_valid``, ``lock_fptr``, ``search``, ``alloc_*``          Held entries, tracker search and allocation.
``repl_quiet``, ``move_*``, ``rcmd_ready``, ``dec_dcmd_ready``  Install engine handshakes.
``maint``, ``maint_retire``                                     Tag writes and retirements of the install engine.
``usable_ways``, ``tie_skew1``, ``reloc_attempts``              ``MODE`` fields, so relocation is on or off at will.
``u_tag.rd_tag``                                                Tag RAM read data.
``u_repl.u_draw.gen_out``                                       Generator words of the draw unit.
``u_csr.walk_regions``                                          Regions the walker holds, so write 3 is taken or refused at will.
==============================================================  =======================================================

The cut proofs take the three assertions of the table below as assumptions
(``chformal -assert2assume``).

=================  ===========================================================================================================
Assumption         Statement
=================  ===========================================================================================================
``a_conf_miss``    While the conflict engine runs, the decision's operation does not turn into a hit.
``a_scope_parts``  Every lookup carries partition 0, or partition 1 once write 3 of the script has been taken.
``a_scope_split``  The script's B is neither empty nor all 16 regions.
=================  ===========================================================================================================

The first two hold in the slice but are not proved. Both are asserted in
the ``bmc`` task. ``a_conf_miss`` replaces what the cut removes: with free tag RAM data a
re-read after a tag write can turn the held miss into a hit, which then
fires while the engine runs. In the slice a re-read cannot bring the
request's own line into its sets, because an install of that line in flight
would have made the request merge. ``a_scope_parts`` restates what the
script's domains give the index unit, which the cut leaves free.
``a_scope_split`` limits the proof to splits in which no partition that
receives requests is empty. With an empty partition ``a_conf_quiet`` fails
(``quiet_bmc``, section 5), and the proof does not cover B = 0 or B = all
16 regions. With the three assumptions, ``a_conf_quiet`` is proved together
with property 4.

The table below gives the runs of ``formal/dbl_part.sby`` on this RTL. They
were made two at a time on the shared machine under a load of about 12.
``make formal`` took 95 s for ``cut_induct`` alone. The ``safety`` task of
``dbl_formal.sby``, which asserts the checker's ``a_draw_region``,
``a_install_region``, ``a_move_free``, ``a_conf_quiet`` and ``a_conf_miss``
in the reset configuration, passed at depth 20 in 151 s with the checker in
place.

===============  =======================  ================  =====================  ===========================================  ======
Task             Model                    Engine            Mode                   Result                                       Time
===============  =======================  ================  =====================  ===========================================  ======
``cut_induct``   cut                      smtbmc yices      k-induction, depth 3   proved                                       99 s
``bmc``          slice                    smtbmc bitwuzla   BMC, depth 20          no counterexample                            223 s
``cut_reach``    cut                      smtbmc yices      cover, depth 24        see below                                    249 s
``quiet_bmc``    cut, any split           smtbmc bitwuzla   BMC, depth 14          ``a_conf_quiet`` fails at step 11            102 s
``free_bitmap``  cut, bitmaps free        smtbmc bitwuzla   BMC, depth 18          counterexample at step 15 (section 5)        702 s
===============  =======================  ================  =====================  ===========================================  ======

In the cut model, under the same assumptions as ``cut_induct``,
``c_part1_regions`` is reached at step 8, ``c_install_drawn`` and
``c_part1_install`` at step 10 and ``c_install_choice`` at step 15, so the
assumptions leave drawn installs of both partitions and conflict choices in
the proof. ``c_move`` is reached at step 22, and ``c_install_relocated`` was
not reached within 24 steps, so no install after a relocation was seen. On the uncut slice the
``reach`` task (cover, depth 24) reached ``c_install_drawn`` at step 13 and
``c_part1_regions`` at step 16, after the walk of B, so the depth-20 ``bmc``
run covers drawn installs of partition 0 but no conflict choice. The run
was stopped while it wrote the trace of step 16, so ``c_part1_install``
has no depth on the slice.

``free_bitmap`` replaces the register file's bitmaps by free inputs, so any
sequence of ``PART_REGIONS`` writes is allowed, and leaves out the
invariants, which assume that regions leave a partition only before
traffic. It takes ``a_conf_quiet`` as an assumption, so its failure does not
come from the case of ``quiet_bmc``. It checks assertions from step 12 on (``skip``). It found the
counterexample in 110 s and took the rest of its time to write the trace.
Its failure is the finding of section 5, and ``cut_induct`` therefore holds only for the
register script, in which regions leave a partition before the first
lookup.

3.5 Response bound
------------------

Property 5 is checked by ``dbl_formal_bound`` (``formal/dbl_formal_bound.sv``),
which the slice harness places as ``u_bound``. It watches the request whose
ID equals a free constant, counts the cycles from its last request beat to
its last response beat and asserts ``a_answer_bound`` when ``MEM_LATENCY``
is set. Because the IDs are a count, the solver can watch any request of the
trace, including one taken behind other requests. The covers ``c_watch_*`` of
section 2 show what the watched request can go through. The runs of this
section keep only the checks of ``u_bound`` and the two covers
``c_replay_primary`` and ``c_give_up`` (``chformal`` in
``formal/dbl_bound.sby``), so properties 1 to 4 add no solver work to them.

The worst case of one request follows from the design description and the
traces of the runs below, with memory answering every handshake within M
cycles and the response port always ready. The table below gives the terms.

==========================================  ==========  =====================================================================
Term                                        Cycles      Source
==========================================  ==========  =====================================================================
Last request beat to decision               6           Pipeline table, cycles 1 to 7
Decision to AR                              6           Install and victim resolution, seen in the trace of the first request
AR handshake and two R beats                3M + 2      Memory bound, ``o_axi_rready`` low one cycle at most per beat
Second R beat to last response beat         5           Response buffer write, RAM read, prefetch and two beats
Read miss, T_m                              19 + 3M     Sum of the four terms above
Four locked draws (R7)                      8           One or two cycles per redraw
Replay to its decision (R3)                 7           Admission 2, index 2, tag stage 3
One write-back entry, T_w + 4               3M + 5      AW, two W beats and B within M each, four cycles of upkeep
Own replay and merge of a partial Write     12          Replay 7, merge two cycles after the read, response 3
One response ahead in the buffer            2           Two beats
==========================================  ==========  =====================================================================

A request alone misses in at most T_m. The R7 path adds the four draws and
then reads uncached, T_m + 8. A waiter on the R3 path waits for its primary's
answer (at most T_m after it is taken), replays and then misses as the new
primary, 39 + 6M in all. A partial Write replays its own slot after the fill
and merges its bytes, 12 more on either path, so the longest path of one
request is 51 + 6M. A dirty victim waits for the two write-back entries,
which write-backs of earlier requests can still hold, 2(3M + 5). Every other
request in the pool while the watched one waits, older or younger, can hold
the decision stage, a tracker, the write-back entries and memory, and its
response can be written to the response buffer first, which leaves in write
order. Each adds at most T_m + 8 + 12 + 3M + 5 + 2 = 46 + 6M cycles. A
request that shares the pool with k others is therefore answered within 61 +
12M + k(46 + 6M) cycles, 73 + 52k at M = 1 and 385 cycles with the six other
requests the pool can hold. The sum leaves out relocation moves and
maintenance stalls of the tag stage, and its terms are taken from the design
description and from traces, not proved.

That figure cannot be checked on the slice. The first request is taken at
step 7, and a pass at depth D covers only the requests taken at step D -
``BOUND`` - 2 or earlier, so a run would have to be 82 steps deep before it
stated anything at M = 1. The runs below reach depth 38 at most. They check
``BOUND`` = 24, below the derived figure for every k, so a pass states more
for the requests it covers.

The table below gives the runs of ``formal/dbl_bound.sby``, each with one
solver process, on the current RTL with ``MEM_LATENCY`` = 1. The last two
rows are runs of the ``bound`` task with other figures. The machine ran other
proofs and simulations at the same time, under a load of 8 to 14.

================  ==========  ========  =====  ====================================================================  ======
Task              Harness     Mode      Depth  Result                                                                Time
================  ==========  ========  =====  ====================================================================  ======
``tag``           tag stage   abc pdr          Proved, every assertion of the table below                            6 s
``tag_reach``     tag stage   cover     16     ``c_replay_primary`` at step 8, ``c_give_up`` at step 11              5 s
``reach``         slice       cover     26     Every cover reached (below)                                           512 s
``bound``         slice       BMC       33     No counterexample for ``BOUND`` = 24                                  1110 s
``bound_deep``    slice       BMC       38     Fails at step 33                                                      2412 s
``bound``, 22     slice       BMC       31     Fails at step 30                                                      595 s
``bound``, 16     slice       BMC       30     Fails at step 24                                                      183 s
================  ==========  ========  =====  ====================================================================  ======

The ``bound`` result comes from a run to depth 34 that was stopped by its
time limit of 2,400 s while it checked step 33, and its time is that of the
first 33 steps. Both failures are on the first request, a Read miss taken at
step 7, so the assertion is live. With ``BOUND`` = 22 the trace shows why the
lone figure T_m is not enough: the read's beats arrive 14 cycles after it is
taken, but two younger malformed Reads, answered REQ_ERR, were written to the
response buffer first, and the read's last beat leaves at step 30.

The ``reach`` run reaches ``c_watch_loaded`` at step 9, ``c_watch_answer``,
``c_give_up`` and ``c_watch_give_up`` at step 17, ``c_watch_trackers_full``
at step 18, and ``c_replay_primary`` and ``c_watch_replay_primary`` at step
24. In its traces the first request is taken at step 7, the request that
gives up (R7) at step 8, the loaded request at step 9 behind two open
requests, and the waiter that becomes its tracker's primary after a
Clean-Invalidate miss (R3) at step 10, also behind two open requests.

The ``bound`` run at depth 33 covers only requests taken at step 7, the
earliest a one-beat request can be taken. The ``bound_deep`` run fails at
step 33 on the first request, a partial Write miss whose last beat is taken at
step 8. It waits 24 cycles because it replays its own slot after the fill and
merges its bytes (section 7.4 of the design description), a term the sum
above includes and ``BOUND`` = 24 does not. The failure is expected from the
derivation and is not a defect. No run with a larger ``BOUND`` was made, so no
slice pass covers the R3 or R7 request (taken at steps 8 and 10) or a request
taken while all four trackers are active (step 18).

The tag stage harness (``formal/dbl_tag_bound_top.sv``) drives ``dbl_tag``
alone from free inputs and proves the assertions of the table below without
a depth limit. They hold the R3 and R7 terms of the sum, whatever the rest of
the slice does.

=======================  =====================================================================================
Assertion                Statement
=======================  =====================================================================================
``a_tries_match``        The harness count of draw tries of the held operation equals the stage's own count.
``a_tries_limit``        No operation makes a fifth draw try.
``a_try_ends``           A draw try either fires or redraws, and it redraws only before the fourth try.
``a_give_up_fires``      The fourth locked draw fires an uncached decision without an install.
``a_replay_no_merge``    A replay never merges into a tracker.
``a_replay_primary``     A replay that is neither squashed nor in error and needs a tracker fires ``DEC_REPLAY_PRIMARY`` of its own tracker.
``a_primary_own``        Every ``DEC_REPLAY_PRIMARY`` comes from a replay and names the replay's own tracker.
=======================  =====================================================================================

The proof is live: with the limit of ``a_tries_limit`` lowered to three
tries, ``abc pdr`` finds the fourth try at step 11. The pieces combine as
follows. The tag stage proofs bound the R7 term by four draws and make the R3
replay the tracker's own primary, so neither path repeats. The tracker side
of R3 (the search that skips a replay's own tracker, and the squash of later
replays after a new primary) has no harness of its own and is only reached
by the slice cover run. The remaining terms of the sum come from the design
description and the traces. Runs with M above 1 were not made.

3.6 Status of the properties
----------------------------

The table below sums up.

===  ========================================================================================
No.  Status
===  ========================================================================================
1    Bounded, depth 34 (``deep``) and depth 28 in CI (``safety``), on the slice harness, past the first hit (step 24) and the first eviction of a valid entry (step 27). No counterexample. Not proved: the induction of section 3.3 is not closed, and ``a_inv_tracker`` is false on this RTL.
2    Bounded, depth 34 (``deep``) and depth 28 in CI (``safety``), on the slice harness. No counterexample. Not proved. No invariant yet ties a pending install to the absence of its address in the store (tracker search, merges and the placement of tags by the index function).
3    Bounded, depth 34 (``deep``) and depth 28 in CI (``safety``), on the slice harness. No counterexample. Hits are reachable from step 24 and replayed hits by step 30 (section 3.2).
4    Proved (unbounded, k-induction) on ``dbl_repl_draw`` at the formal, layout and full sizes, for both candidates. On the slice with two partitions (``a_install_region``), bounded at depth 15 (``deep`` with the partition script); the induction of section 3.4 has no result.
5    Bounded on the slice at M = 1 (``BOUND`` = 24, depth 33), which covers only the first request. The deeper run fails for ``BOUND`` = 24 on a partial Write, as the derivation expects, so no slice pass covers a request on the R3 or R7 path. The R3 and R7 paths are reached on the slice, and their terms are proved without a depth limit on the tag stage. The derived bound, 73 + 52k cycles at M = 1 for a request that shares the pool with k others, is not proved.
1    Bounded, depth 20 (``safety``), on the slice harness. No counterexample. Not proved: the induction of section 3.3 is not closed.
2    Bounded, depth 20 (``safety``), on the slice harness. No counterexample. Not proved. No invariant yet ties a pending install to the absence of its address in the store (tracker search, merges and the placement of tags by the index function).
3    Bounded, depth 20 (``safety``), on the slice harness. No counterexample, but no run reaches a hit (section 3.2).
4    Proved (unbounded, k-induction) on ``dbl_repl_draw`` at the formal, layout and full sizes, for both candidates. On the slice with the partition script, proved for every install (drawn victims, conflict choices, installs after a relocation) on the cut model of section 3.4, for every split that leaves both partitions regions, under the unproved assumptions ``a_conf_miss`` and ``a_scope_parts``. Bounded at depth 20 on the uncut slice. Not proved for ``PART_REGIONS`` writes under traffic, where a conflict choice can evict an entry of a removed region, nor for an empty partition, where the conflict engine can outlive its decision (section 5).
5    Bounded, depth 20, ``BOUND`` = 12, memory answering at once, on the slice harness before this round's change. No counterexample. Not rerun. Not proved for a loaded slice, and R3 and R7 are not reached.
===  ========================================================================================

The depth-20 figures come from the runs of section 3.1, made on this RTL
with the harness as it was before the changes of this round, and were not
repeated after them.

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
``a_access_bijection``  all            On every data read or write of a hit, the entry's metadata is valid and names a valid tag that names the entry and holds the request's domain and address.
``a_hit_domain``        all            On every hit, the tag holds the request's domain and address.
``a_draw_region``       all            As property 4 for the registered candidate, whenever a draw is taken.
``a_install_region``    all            As ``a_install_region`` of the slice harness, on every install that fires.
``a_answer_id``         all            While a request of an ID is open, a response of that ID ends within ``RESPONSE_BOUND`` (65,536) cycles in which the response channel could move.
``a_answer_gap``        all            While a request is open, a response ends within ``RESPONSE_BOUND`` (65,536) cycles in which the response channel could move.
``a_draw_region``       all            As property 4 for the registered candidate, whenever a victim draw is taken (``draw_try``).
``a_install_region``    all            As ``a_install_region`` of the slice harness, on the evicted entry (``dec_fptr``) of every install that fires, conflict choices included.
``a_move_free``         all            When the install engine takes a relocation move, the target way of the tag copy holds no valid tag.
``a_conf_miss``         all            While the conflict engine runs, the decision's operation is not a hit (assumption of section 3.4).
``a_answer_id``         all            While a request of an ID is open, a response of that ID ends within ``RESPONSE_BOUND`` (4096) cycles in which the response channel could move.
``a_answer_gap``        all            While a request is open, a response ends within ``RESPONSE_BOUND`` (4096) cycles in which the response channel could move.
======================  =============  ==========================================================================

The scans are left out at the layout and full sizes, where a store has
thousands of words. The testbench reuses request IDs, so ``a_answer_id``
bounds the time between answers of one ID rather than each request's wait.
Its count restarts at every answer of the ID.

``RESPONSE_BOUND`` is one figure for all three sizes. At most 64 requests
share the request pool, and each request ahead of another holds the slice for
at most one read and one write round trip at the slowest memory the tests
configure (400 cycles each, plus the pipeline), which is less than 1,024
cycles. 64 x 1,024 gives 65,536. The known issue ``r6_min_raise`` at the
layout size exceeds it, and that test is the one that fails.

The maximum of the ``a_answer_id`` count in the formal-size tests
below, read with a temporary report that is not part of the testbench, was
13,608 cycles (``min_sum_saturated``), followed by 6,334
(``wbb_random_dirty``) and 2,929 (``r6_min_raise``). The longest gap counted
by ``a_answer_gap`` was 1,153 cycles. The first exceeds the 8 x 1,024 cycles
that the same reasoning gives for the 8 pool slots of the formal size, so a
request there waited longer than the requests ahead of it can explain. It
passes only because the figure is set for the largest pool.

The proved draw properties are covered in simulation only in part.
``a_draw_region`` of ``dbl_props`` checks the candidate that the decision
takes, which is the head or, after a take in the compare cycle, the word
behind it, but no assertion checks ``o_draw_next_fptr`` at the unit output.
``dbl_repl_draw`` asserts the rank range (``a_rank_range``) and the queue
fill (``a_gen_fill``), but not the agreement of its registered region counts
with the bitmaps.

The statements of properties 1 to 3 in ``dbl_props`` were compared with
those of the slice harness on this RTL. They match, with two differences
that make the simulation checks stronger, not weaker. ``a_hit_pointers`` also
requires the way of ``hit_loc`` to be below 3, and ``a_access_bijection``
checks every data access of a hit against the store copies, which the
harness does not. The busy terms read the same pending list, whose entries
keep the field order busy, claim, location.

``dbl_props`` was run on this RTL with the testbench, built by
``dv/run_tests.py`` for the formal size with the simulator, in the
formal-size entries of ``smoke``, ``rw_basic``, ``evict_clean``,
``evict_dirty`` (seeds 1 and 2), ``merge``, ``clean_inv``,
``two_domains_same_addr``, ``random_serial`` (seeds 1 and 2),
``random_concurrent`` (seeds 1 and 2) and ``r3_replay_miss`` of
``dv/tests/tests.list``. The 13 tests passed, and no assertion of
``dbl_props`` failed. The layout-size and full-size entries, where the
store scans are left out, were not run.

``dbl_props`` was run with the testbench on the current RTL, built by
``dv/run_tests.py`` for the formal size with the simulator, in all 81
formal-size entries of ``dv/tests/tests.list``. 79 passed. The two entries of
``conflict_locked`` are known issues, and one of them failed on its own
check, not on an assertion of ``dbl_props``. No assertion of ``dbl_props``
failed. The layout-size and full-size entries were not run.

After ``a_install_region`` moved to the evicted entry and ``a_move_free`` was
added, the partition, walker, stash, conflict and relocation tests were run
with ``dv/run_tests.py --build-dir build/fvpart --jobs 2`` on a list of 21
entries: ``walk_serial``, ``walk_reset``, ``region_reassign``,
``stash_partition`` and ``part_victim_stats`` at the formal and layout sizes,
``partition_shares`` and ``r11_reloc_isolation`` at the layout size, and
``partition_min_limit``, ``conflict_eviction`` (two seeds), ``conflict_locked``
(two seeds) and ``relocation_serial`` (seeds 1, 3 and 4) at the formal size,
with ``relocation_serial`` seed 6 at the layout size. Nineteen passed. The two
that failed, ``conflict_locked`` seed 2 and ``r11_reloc_isolation``, fail in
their own checks and are listed in ``dv/tests/known_issues.list``. No
assertion of ``dbl_props`` or of the RTL fired in any of the 21 runs, and the
relocation tests take moves, so ``a_move_free`` and the RTL's ``a_conf_quiet``
held over them. ``a_conf_miss`` was added after these runs, and the
formal-size entries of ``conflict_eviction`` (two seeds), ``conflict_locked``
(seed 1), ``relocation_serial`` (seeds 1, 3 and 4), ``stash_partition`` and
``region_reassign`` were run again with it. All eight passed without an
assertion.

5. Findings
===========

Property 4 fails when a region leaves a partition while a conflict choice
of that partition is under way. The conflict engine (``dbl_tag_conf``) forms
its candidate mask from the bitmap in the mask state and does not look at the
bitmap again, and the decision fires the choice without a check of its own.
In the counterexample of ``free_bitmap`` the mask holds a candidate whose
region is set, the bitmap then loses that region, and the choice fires
later and evicts that entry. The interface specification (section 8.4)
requires that no conflict choice uses a removed region from the cycle after
the write's access phase. The same gap lets a walk pass the entry before
the choice's install writes it, so a line of the partition can stay in a
region it no longer owns. The drawn victims do not have this gap, because a
changed bitmap holds the draw port invalid for a cycle, which drops the
registered candidate.

``dbl_tag`` can also start the conflict engine for a miss whose partition
has no regions. When an operation moves into the decision stage while the
draw port still serves the operation before it in another partition, its
empty flag is copied from that other partition and fetched again in the
next cycle. The engine may start in that first cycle. Once the flag shows
the empty bitmap, the decision no longer waits for the engine and fires
uncached while the engine runs, against the assertion ``a_conf_quiet`` of
``dbl_tag``, and the next operation finds the engine busy or holding a
result formed for the sets of the one before. In the ``quiet_bmc`` trace,
with B = 0 and so partition 1 empty, an operation of partition 0 that takes
no victim fires while its candidate is still fetched, a conflicting miss of
partition 1 moves in, the engine starts in its first cycle, and the miss
fires uncached one cycle later. The trace is of the cut
model, in which the conflict comes from free tag data. On the slice the two
sets must first be filled, which the bounded runs do not reach. No
other property of the requirements failed in any run, and no induction step
ended in a state that was shown to be reachable. The simulation runs of
section 4 raised no assertion of ``dbl_props``. The release window of the
earlier RTL, in which a released entry's metadata was cleared before its tag,
is closed: the install engine now clears the metadata in the cycle the port
takes the tag write (``dbl_repl``, ``meta_clear_now``), and the slice harness
passes without the terms that excused it.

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

The table below lists the tasks of ``dbl_formal.sby``.

===============  ===========  =====  ==========================================================
Task             Mode         Depth  Parameters
===============  ===========  =====  ==========================================================
``safety``       BMC          20     none
``bound``        BMC          20     ``MEM_LATENCY`` = 1, ``BOUND`` = 12
``bound_slow``   BMC          20     ``MEM_LATENCY`` = 3, ``BOUND`` = 16
``deep``         BMC          30     none
``reach``        cover        36     none
``pdr``          abc pdr             none
``induct``       k-induction  3      ``INDUCT`` = 1, ``BIJECTION_ONLY`` = 1
``invariants``   BMC          20     ``INDUCT`` = 1
===============  ===========  =====  ==========================================================

``make formal`` runs ``safety``, the ``tag`` task of ``dbl_bound.sby`` and
the three draw tasks of ``dbl_draw.sby``. ``make formal-deep`` runs the
``reach``, ``bound`` and ``bound_deep`` tasks of ``dbl_bound.sby``, each of
which takes longer than the CI budget allows (section 3.5).
The ``bound`` task of ``dbl_formal.sby`` checks the same assertion with
properties 1 to 4 beside it and is in neither target. The other tasks are not
in either target, nor is the ``reach`` task of ``dbl_draw.sby``. A ``reach``
task fails whenever a cover statement is out of reach, which measures the
runs rather than the design. The ``pdr`` task runs ``abc pdr`` on the slice
harness without the invariants.
The tasks of ``dbl_part.sby`` are given in section 3.4. ``make formal`` runs
``safety`` and ``bound``, the three draw tasks of ``dbl_draw.sby`` and
``cut_induct`` of ``dbl_part.sby``. The other tasks are not in it.
``make formal-part`` runs ``bmc`` and ``free_bitmap`` of ``dbl_part.sby``
outside CI, and fails for as long as ``free_bitmap`` finds the counterexample
of section 5. The ``reach`` tasks of ``dbl_draw.sby`` and ``dbl_part.sby``
are not in ``make formal`` either. A ``reach`` task fails whenever a cover
statement is out of reach, which measures the runs rather than the design.
The ``pdr`` task runs ``abc pdr`` on the slice harness without the
invariants.
