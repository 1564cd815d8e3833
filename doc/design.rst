=====================================
Dibbler-LLC Slice Design Description
=====================================

1. Pipeline
===========

A request flows through admission (``dbl_ingress``), two index stages
(``dbl_idx``), the tag RAM read and the decision stage (``dbl_tag``), and the
data store (``dbl_data``), which also owns the response port. The trackers and
the AXI4 master (``dbl_mshr``), the generator, metadata and install engine
(``dbl_repl``) and the registers (``dbl_csr``) sit beside this path. The ports
of every unit are fixed in its RTL file, and the records that cross units are
defined in ``dbl_pkg``.

The unloaded read-hit path is ten cycles. The table below gives the register
that ends each cycle.

=====  ==============================================  ======================
Cycle  Work                                            Ends in
=====  ==============================================  ======================
1      Port register, partition lookup                 ingress port register
2      Queue bypass, arbitration                       ``o_adm_req`` register
3      Index rounds 0 to 2                             ``dbl_perm`` stage 1
4      Index rounds 3 to 5                             ``o_set`` register
5      Tag RAM read                                    RAM output, search register
6      Tag compare, tracker search, victim candidate   compare registers
7      Decision                                        decision outputs
8      Data RAM read                                   RAM output
9      Data output register                            read register
10     Response register                               ``o_rsp_*``
=====  ==============================================  ======================

Cycle 1 is the cycle in which the request beat is accepted, and its partition
lookup works on the port inputs. The table below gives each unit's share of
the unloaded latency, from the cycle its input transfers to the cycle its
output is valid.

===============  =======================================  ======
Unit             From, to                                 Cycles
===============  =======================================  ======
``dbl_ingress``  request beat to ``o_adm_valid``          2
``dbl_idx``      ``i_valid`` to ``o_valid``               2
``dbl_tag``      ``i_valid`` to ``o_dcmd_valid``          3
``dbl_data``     ``i_dec_valid`` to ``o_rsp_valid``       3
===============  =======================================  ======

The decision outputs of ``dbl_tag`` (``o_dec``, ``o_rcmd``, ``o_dcmd``,
``o_credit``) are registers. The data store reads its RAM in the cycle a
command arrives when its queue is empty.

Every handshake between units is valid/ready, where a transfer happens in a
cycle with both high and valid never depends combinationally on ready. Outputs
named ``o_*_valid`` without a ready are single-cycle pulses that the receiver
always takes.

2. Admission
============

The request pool (``dbl_ingress_pool``) holds ``POOL_SLOTS`` slots. Write data
and byte enables of both beats live in a one-read one-write RAM read by
``dbl_data`` through the pool read port (data one cycle after
``i_pool_rd_en``). A slot is freed when ``dbl_data`` reports the last response
beat of its request (``i_rsp_done``), which also returns the request's
response room (``beats``). ``o_adm_req.full`` is set for a Write or Stash whose 64 byte
enables are all set.

Miss entries are counted per partition (``H[p]``). A grant of a new request
or of an internal operation adds one to the partition's count.
``i_credit_valid`` (a decision that did not keep a miss entry) and
``i_ent_free_valid`` (a miss entry retired) each subtract one from the named
partition, and an entry returned in cycle ``t`` can be granted in cycle
``t + 2``. The interface specification gives the quota rule. A partition may
hold ``MISS_ENTRIES - TRACKERS`` entries beyond its maximum, because its
trackers are bound only at AR issue.

Replays (``i_replay_*``) enter a register and then a one-entry buffer of the
partition of their slot (``dbl_ingress_replay``), so a replay waits only for
its own partition's turn. ``o_replay_ready`` is low only while the register
waits for a full buffer. A buffered replay waits for every older buffered
replay with the same entry index, which keeps the replays of one miss entry in
the order offered. A replay takes neither an entry nor room. Its record is
rebuilt from the pool slot with ``replay``, ``trk``, ``gen`` and ``err`` set
from the buffer. The buffer drops ``err`` of a walker slot when the replay
moves into it from the register, using the pool's registered
``o_slot_internal``, so a walker operation's replay is always decided by
lookup. A slot stays flagged from its hand-over until its release, which
follows its last decision, so the flag cannot change while the replay waits
(``a_walker_no_err``, ``a_walker_replay_no_err``).

Same-address order across partition queues uses one comparator per slot
against the line address at acceptance: a new request is blocked behind the
youngest unadmitted slot with the same address, and is released when that
slot is admitted.

An internal Clean-Invalidate of the region walker (``i_walk_op_*``) takes a
pool slot of its own and waits in a four-entry queue beside the partition
queues, whose head is a register that arbitration reads. It is charged one
miss entry of the partition that ``DOMAIN_PART`` gives its domain when the
walker hands it over, and it is granted in that partition's turn. It takes no response room and never joins the same-address
order. Its slot is flagged in ``o_slot_internal`` until ``dbl_data`` reports
it done, and the release pulses ``o_walk_op_done``.

An internal operation takes an entry only while the free entries exceed the
sum of unused minimums, and no maximum applies to it. It therefore never
waits on a partition at its maximum and never takes an entry that a minimum
reserves. While it waits for an entry, new requests are granted only to
partitions below their minimum, so the next shared entry goes to it. A
partition whose count an internal operation raises past its limit admits
nothing new until the entry returns.

3. Index Stages
===============

``dbl_idx`` instantiates ``dbl_perm`` twice (skew 0 and skew 1 keys, tweak =
domain). The request record moves with the two stages, and ``o_set[s]`` is the
low ``SET_W`` bits of skew ``s``'s output and ``o_spread[s]`` the eight bits
above them, which give the install start way. The stages never stall. A
three-entry output buffer behind the second stage holds lookups while
``i_ready`` is low, and a lookup is taken only while the buffer has room for it
and for every lookup ahead of it. When the buffer is empty the second stage
drives the outputs directly. The generator key is exported with a one-cycle
``o_gen_reseed`` pulse whenever it changes.

The relocation pass uses the same two stages under the active key of the
requested skew. A relocation request has priority at the input, so
``o_ready`` is low in any cycle in which ``i_reloc_idx_valid`` is high and the
lookup waits. ``o_reloc_idx_ready`` is always high. The table below gives the
relocation ports.

=====================  ======  ========  ================================================
Port                   Width   Dir       Description
=====================  ======  ========  ================================================
``i_reloc_idx_valid``  1       in        Relocation request
``o_reloc_idx_ready``  1       out       Always high
``i_reloc_idx_skew``   1       in        Skew whose set is wanted
``i_reloc_idx_addr``   addr_t  in        Line address of the tag
``i_reloc_idx_dom``    dom_t   in        Domain of the tag
``o_reloc_set_valid``  1       out       Result pulse
``o_reloc_set``        set_t   out       Set of the requested skew
=====================  ======  ========  ================================================

A request transferred in cycle ``t`` returns ``o_reloc_set_valid`` and its set
in cycle ``t + 2``, whatever the state of the lookup path, so results come back
in request order. Only the permutation of the requested skew is clocked.

3.1 Key refresh sequencer
-------------------------

``dbl_idx_refresh`` runs the key refresh of the interface specification
(section 6.4) and drives the refresh swap of the key store in ``dbl_idx``. A
request is a ``i_refresh_cmd`` pulse or the rising edge of a registered
threshold compare, which is true while ``i_conflict_threshold`` is not zero
and ``i_conflict_count`` is at or above it. Only the rising edge starts a
refresh, because the count is cleared some cycles after
``o_conflict_clear`` and a level would start a second refresh. A request
outside ``S_IDLE`` is dropped. The table below gives the states in order.

================  ===============================================  ==========================================
State             Action                                           Exit condition
================  ===============================================  ==========================================
``S_IDLE``        None                                             Request
``S_CLEAR``       ``o_refresh_busy``                               ``i_clear_done``
``S_KEY``         ``o_key_request``                                Shadow set committed
``S_STOP``        ``o_adm_stop`` raised                            Next cycle
``S_DRAIN``       Wait for admission to settle                     ``i_ingress_idle``
``S_WALK_START``  Wait for a running walk, then ``o_walk_all``     ``i_walk_busy`` low
``S_WALK_RISE``   Wait for the walk to be seen                     ``i_walk_busy`` high
``S_WALK``        Wait for the walk to end                         ``i_walk_busy`` low
``S_WBB``         Wait for the write-back buffer                   ``i_wbb_empty``
``S_SWAP``        Key swap and ``o_conflict_clear`` pulse          Shadow set committed
``S_DONE``        ``o_events.refresh`` pulse, ``o_gen_reseed``     Next cycle
================  ===============================================  ==========================================

``o_refresh_busy`` is high in every state but ``S_IDLE``, and ``o_adm_stop``
from ``S_STOP`` to ``S_DONE``. Both fall together in the cycle after
``S_DONE``. ``o_adm_stop`` is a register loaded from the next state, which
keeps the state decode out of the admission path. A shadow key word written
after ``S_KEY`` clears the committed flag, and ``S_SWAP`` then waits for the
next commit with ``o_key_request`` high. Every exit condition carries an assertion, and reset returns the
sequencer to ``S_IDLE`` from any state.

The neighbouring units must keep these rules, so that no step is passed on a
flag that is one cycle early:

* Admission makes no grant in a cycle after the first cycle of
  ``o_adm_stop``, and ``i_ingress_idle`` is low from the cycle after any
  grant. ``S_STOP`` gives that one cycle.
* The walker raises ``i_walk_busy`` within four cycles of ``o_walk_all`` and
  holds it until every operation of the walk has completed. The sequencer
  waits to see it high before it waits for it to fall.
* Every write-back of the walk has set ``i_wbb_empty`` low by the cycle in
  which ``i_walk_busy`` falls.

The table below gives the refresh ports of ``dbl_idx``.

==========================  ========  ===  =========================================
Port                        Width     Dir  Description
==========================  ========  ===  =========================================
``i_clear_done``            1         in   RAM clear has ended
``i_refresh_cmd``           1         in   ``COMMAND.REFRESH`` written, pulse
``i_conflict_threshold``    CNT_W     in   ``CONFLICT_THRESHOLD``, zero disables
``i_conflict_count``        CNT_W     in   ``CNT_CONFLICTS``
``i_ingress_idle``          1         in   Admission and trackers idle
``i_walk_busy``             1         in   ``STATUS.WALK_BUSY``
``i_wbb_empty``             1         in   No write-back buffer entry in use
``o_refresh_busy``          1         out  ``STATUS.REFRESH_BUSY``
``o_key_request``           1         out  Sets ``IRQ_STATUS.KEY_REQUEST``
``o_adm_stop``              1         out  No new request is granted
``o_walk_all``              1         out  Walk all regions, pulse
``o_conflict_clear``        1         out  Clear ``CNT_CONFLICTS``, pulse at the swap
``o_events``                events_t  out  ``refresh`` bit only
==========================  ========  ===  =========================================

4. Tag Stage and Decision
=========================

4.1 Lookup pipeline
-------------------

Each (skew, way) is one ``dbl_ram_sp`` of ``SETS`` tag words. A lookup passes
three stages, one cycle each when nothing stalls: the read stage reads all
``2 * WAYS`` RAMs at the two sets, the compare stage matches the RAM outputs
against the request and the pending list, and the decision stage picks the
outcome from registers only. Every stage holds at most one operation, and a
new lookup is accepted in every cycle in which the compare stage empties or
moves on. The table below gives what each stage registers for the next.

===========  ===============================================  ================================================
Stage        Work                                             Registered at the end
===========  ===============================================  ================================================
Read         Accept from ``dbl_idx``, RAM read at ``i_set``   Request, sets and start bits, search register,
                                                              RAM outputs
Compare      Tracker search from the search register, tag     Hit, hit FPTR and location, install way
             compare in ``2 * WAYS`` ways, busy and claim     of each set, order of the two invalid counts,
             check, invalid counts, victim candidate for      conflict, candidate FPTR, tie bit, lock and
             the operation's own partition                    empty flags
Decision     Outcome from the compare registers, the          ``o_dec``, ``o_rcmd``, ``o_dcmd``, ``o_credit``,
             registered search result and the candidate       pending entry, ``seq``, events
===========  ===============================================  ================================================

A way hits when its tag is valid, matches address and domain, and is not
busy. A way is invalid when it is usable, its tag is not valid and no pending
entry claims it. The install way (interface specification, section 5.3) and
the count of invalid ways are formed per set in the compare stage, so the
decision only chooses the skew. The start way is formed from the registered
start bits and ``i_usable_ways``, and the way at or above the start and
the lowest way are encoded in parallel, so only a final select is added to the
encode of the late way vector. A read of the conflict engine carries zero
start bits, so a relocation target is the lowest invalid way.

The compare stage drives ``o_draw_part`` with its own partition and registers
the queue head (``i_draw_*``) as the candidate when it moves on. When the
decision takes an output in that same cycle, the word behind the head
(``i_draw_next_*``) is registered instead. The registered candidate is
therefore always the queue head for the operation in the decision stage.

4.2 Pending list
----------------

The tag stage keeps an ordered list of in-flight installs and invalidations
(``PEND_DEPTH`` = 8 entries). Each entry holds the entry being evicted or
removed (its *busy* FPTR) and, for an install, the location claimed for the
new tag. A tag whose FPTR equals a busy FPTR is busy, and every claimed
location is occupied. ``i_maint_retire`` counts the entries whose last tag
writes are presented on the maintenance port in that cycle, and the same
number of the oldest entries is removed (two in a paired cycle, section 4.5).
A decision that needs a new entry stalls while the list is full.

4.3 Stalls
----------

Every stall holds the decision stage and the compare stage behind it. A
compare-stage operation that cannot move on reads its two sets again in the
next lookup cycle and repeats its search, so its RAM data is never older than
one cycle when it moves. The table below gives every stall.

==================================  =====================================================
Stall                               Effect
==================================  =====================================================
Needed ``o_dcmd`` or ``o_rcmd``     Decision holds. Compare holds and re-reads.
register full and not taken
Pending list full, entry needed     Decision holds. Compare holds and re-reads.
Locked candidate, fewer than four   Candidate taken, decision holds. The new candidate
draws                               is the next word when ``o_draw_part`` shows the
                                    decision's partition, otherwise it is fetched in
                                    the next cycle (one or two cycles per redraw).
No candidate registered (queue      ``o_draw_part`` shows the decision's partition for
empty, a new key or bitmap, or the  one cycle and the head is registered.
port served the other stage)
Maintenance cycle                   No RAM read and no new lookup. A compare-stage
                                    operation without fresh RAM data waits for its
                                    re-read. A held decision becomes stale.
Stale decision                      Does not fire. Its sets are read again (ahead of
                                    the compare stage) and the next compare cycle
                                    reloads its compare registers.
RAM clear after reset               No lookup.
==================================  =====================================================

4.4 Forwarding
--------------

Two operations on one set, at any spacing and through any stall, give the
result of executing them one after the other. The compare stage sees the
pending list as it stands after the current cycle, and the outcome of the
decision stage is forwarded into it. That outcome is forwarded whether or not
the decision fires, because the compare results move on only in a cycle in
which it fires. The table below gives every forward.

==============================  ==========================  ====================================================
Source                          Into                        Effect
==============================  ==========================  ====================================================
Install of the decision stage   Compare                     Claimed way of the same set is not invalid
Install or Clean-Invalidate     Compare                     Tag with the victim or removed FPTR is busy
hit of the decision stage
Maintenance write in the        Compare                     Write data replaces the RAM output of the same
cycle                                                       (skew, set, way), and the pending entries retired
                                                            in the cycle no longer count
Maintenance cycle while the     Decision                    Decision marked stale and re-read
decision holds
Decision fired in the cycle     Decision                    ``DEC_ALLOC`` or ``DEC_REPLAY_PRIMARY`` of the same
the operation entered the                                   address turns a non-replay into ``DEC_MERGE``
decision stage                                              into that tracker
Same                            Decision                    ``DEC_REPLAY_PRIMARY`` of the same tracker squashes
                                                            a replay
Same                            Decision                    Its installed or held FPTR locks an equal candidate
==============================  ==========================  ====================================================

The search result and the candidate's lock flag reflect every decision
presented to ``dbl_mshr`` up to the cycle they were registered, so only the
one decision fired in that cycle needs forwarding. No other decision fires
while an operation holds in the decision stage. A lock released after the
candidate was registered is seen at the next draw.

The decision stage keeps its search result while it holds. ``o_search_pin``
has a bit set for the tracker matched by the search of every operation in the
compare or decision stage, and for a forwarded tracker, from the second cycle
after the match until the operation's decision fires. The cycle after a match
is covered by the match itself.

4.5 Maintenance port
--------------------

``i_maint`` carries ``MAINT_OPS`` (4) operations, each a read or a write of one
way of one set. Operations 0 and 1 belong to one command of the install
engine, and operations 2 and 3 to a second command paired with it (section
5.3). In one cycle all valid operations name different (skew, way) RAMs, so a
maintenance cycle holds the tag writes of two installs whenever their four
RAMs differ. Only ``i_maint[0]`` reads, and its data is on ``o_maint_rdata`` in
the next cycle. Maintenance has priority over lookups, and ``o_maint_ready``
is low only during the RAM clear.

4.6 Decision
------------

A decision fires when the decision stage holds a valid lookup and every
output it needs is ready. A stale lookup fires only with one of the first
four outcomes below, which do not depend on the tags. The table below gives
the outcomes in priority order. ``search`` is the registered tracker search
result.

=================================================  ==================================================
Case                                               Outputs
=================================================  ==================================================
Replay with ``search.squash``                      ``DEC_REPLAY_SQUASH``
Replay with ``err`` (never a walker slot)          ``DC_RESPOND`` MEM_ERR (REQ_ERR if malformed), ``DEC_REPLAY_DONE``
Not a replay and ``search.match``                  ``DEC_MERGE`` into ``search.trk``, credit return
Malformed                                          ``DC_RESPOND`` REQ_ERR, credit return
Read hit                                           ``DC_READ``, credit or ``DEC_REPLAY_DONE``
Write or Stash hit                                 ``DC_WRITE`` with respond, ``RC_SET_DIRTY``, credit or ``DEC_REPLAY_DONE``
Clean-Invalidate hit                               ``RC_INVALIDATE``, ``DEC_ALLOC`` or ``DEC_REPLAY_PRIMARY`` with hit
Clean-Invalidate miss                              ``DEC_ALLOC`` or ``DEC_REPLAY_PRIMARY``, no install
Read, Write or Stash miss that installs            draw, ``RC_INSTALL``, ``DEC_ALLOC`` or ``DEC_REPLAY_PRIMARY`` with install
Read, Write or Stash miss served uncached          ``DEC_ALLOC`` or ``DEC_REPLAY_PRIMARY`` with uncached
=================================================  ==================================================

A walker slot's replay is therefore decided by lookup (section 2) and ends as
``DEC_REPLAY_PRIMARY`` or ``DEC_REPLAY_WBB_WAIT`` of a Clean-Invalidate, or is
squashed. A decision that returns a credit for a new request reports
``DEC_REPLAY_DONE`` instead when the request is a replay. A replay never
merges, because ``dbl_mshr`` excludes its own tracker from the search.
``DEC_ALLOC`` uses ``i_alloc_trk``. Admission credits guarantee ``i_alloc_ok``
whenever a non-replay request reaches the decision.

An install takes the registered candidate with ``o_draw_take`` in the
decision cycle. A locked candidate is taken and redrawn, and after four locked
draws the request is served uncached. The tie bit comes from the first
candidate. The decision assigns ``seq`` (a counter of ``RC_INSTALL`` and
``RC_INVALIDATE`` commands, starting at 1 after reset) and puts it in both
``rcmd`` and ``dec``. Other decisions carry the current (last issued) ``seq``
in ``dec``.

4.7 Conflicts and relocation
----------------------------

A miss that may install and whose compare results show a conflict starts the
conflict engine (``dbl_tag_conf``) and holds in the decision stage until the
engine has a result. A running engine holds the decision whatever its outcome,
so a miss that a re-read turns into a hit fires only once the engine is done,
and its firing clears the result before another decision can take it. The start waits until the decision has fetched its own
draw (``d_known_r``), because until then its empty flag can be the one of the
partition that the draw port served before. A running engine holds the
decision even if the empty flag is set meanwhile. The engine samples
``RELOC_ATTEMPTS`` when it starts. It reads tags through the lookup port,
which it takes ahead of every other lookup, and it takes generator outputs
from the head of the draw queue. Each output it takes clears the registered
draw candidate, so the decision fetches the next one before it installs. The table below gives its states.

=================  ==========================================================
State              Work
=================  ==========================================================
``S_DRAIN``        Relocation only. ``o_hold`` is raised and the engine waits
                   until the pending list and ``o_rcmd`` are empty and
                   ``dbl_repl`` is quiet.
``S_READ``         Reads both conflict sets and registers the candidate mask
                   (valid, not busy, usable way) and the entry of every way.
``S_MASK``         Keeps the mask for a relocation. For the conflict choice
                   it also drops entries outside the partition's regions and
                   entries in ``i_lock_fptr``.
``S_COUNT``        Counts the candidates and forms the rank of each one.
``S_PICK``         Takes one output and registers ``(G[16:1] * n) >> 16``.
                   With no candidate a relocation turns to the conflict choice
                   and a conflict choice ends without a result. A choice made
                   again uses the output it took before.
``S_SELECT``       Selects the candidate of that rank. A conflict choice ends
                   here with the candidate's location and entry.
``S_TAG``          Reads the sets again for the picked tag's address and
                   domain.
``S_INDEX``        Sends them to ``dbl_idx`` and waits for the set of the
                   other skew.
``S_TARGET``       Reads that set. Without an invalid usable way the attempt
                   fails, and the next one picks again from the same mask.
``S_MOVE``         Sends the move to ``dbl_repl`` and waits for its done
                   pulse. The relocation ends with the way that the tag left.
=================  ==========================================================

The hold lasts from ``S_DRAIN`` until the move is done or the engine turns to
the conflict choice. While it is high, ``dbl_repl`` issues no release and no
walker lookup, so the tags the engine has read do not change and no
maintenance cycle takes the lookup port. A relocation therefore sees every
older install and invalidation written, and every younger operation is looked
up after the move, because the compare and read stages behind the decision
read their sets again before they move on.

A decided conflict no longer depends on the compare results, so its decision
may fire while stale. After a relocation the request installs as in section
4.6 into the way the tag left, with its own output and locked redraws, and the
tie bit is not used. After a conflict choice it installs the picked entry at
the picked location with no further output, and ``dbl_repl`` evicts the old
line as the victim of that install. Without a result the request is served
uncached. Maintenance writes during a conflict choice touch only busy, claimed
or held tags, none of which can be a choice candidate, so the choice needs no
hold.

A held choice is compared in every cycle with the current bitmap of its
partition, using the registered entry and partition. When its region has
gone, the engine raises ``o_choice_lost`` in that cycle, which holds the
decision, and forms the mask again from ``S_MASK``. No decision therefore
fires on a removed region from the first cycle of the new bitmap. The flag
enters only the decision's hold, and the forwarded claim and the command
fields still take the held choice, which keeps the bitmap select off the
compare path. A region removed before the pick needs no check of its own,
because only the picked region reaches the install.

The table below gives the ports added for the engine.

========================  =========  ==============================================
Port                      Direction  Description
========================  =========  ==============================================
``i_reloc_attempts``      in         ``MODE.RELOC_ATTEMPTS``
``i_part_bitmap``         in         Region bitmaps of the partitions
``i_lock_valid/fptr``     in         Entries held by trackers
``i_draw_scale``          in         ``G[16:1]`` of the draw queue head
``o_reloc_idx_*``         out        Address, domain and skew sent to ``dbl_idx``
``i_reloc_set_*``         in         Set of the other skew, in order
``o_hold``                out        No release or walker lookup in ``dbl_repl``
``i_repl_quiet``          in         Install engine empty and maintenance idle
``o_move_*``              out        Entry, old and new location, address, domain
``i_move_done``           in         Tag writes of the move taken
``o_conflict_valid/dom``  out        Conflict event and its domain
========================  =========  ==============================================

The engine pulses ``reloc_attempt`` with each output it takes for a
relocation and ``reloc_success`` with each move. ``conflict`` is counted when
a conflict choice or an uncached conflict fires.

4.8 Write-back reservation
--------------------------

A decision whose outcome can queue a write reserves a WBB entry when it
fires. These outcomes are an install (a conflict choice included), a
Clean-Invalidate hit (walker operations included) and a Write or Stash served
uncached. The check is made before the victim draw and before the conflict
engine starts. A Read miss of an empty partition never needs an entry, and a
Read that ends uncached after a conflict or four locked draws takes none.

``i_wbb_avail`` is registered in ``dbl_mshr`` and lags the decision by one
cycle, so the decision subtracts its own reservation of the previous cycle,
which is on ``o_dec`` and not yet counted. No other decision can take an entry
between the check and the fire, because one decision fires at a time. The
table below gives the rule. ``held`` is ``wbb_held`` of a replay.

============================================  ===============================================
Case                                          Outcome
============================================  ===============================================
Needs an entry, ``held``                      Fires as usual, ``wbb_take = 0``
Needs none, ``held``, not squashed            Fires as usual, ``wbb_drop = 1``
Needs an entry, not ``held``, one available   Fires as usual, ``wbb_take = 1``
Needs an entry, not ``held``, none available  ``DEC_WBB_WAIT`` for a new request,
                                              ``DEC_REPLAY_WBB_WAIT`` for a replay
============================================  ===============================================

A wait takes its miss entry as ``DEC_ALLOC`` or ``DEC_REPLAY_PRIMARY`` would,
with the same forwarding, so a younger request to the address merges behind
it and a younger replay of the entry is squashed. It installs nothing, takes
no generator output, issues no ``rcmd`` or ``dcmd``, returns no credit and
keeps ``seq``. Hits and misses are counted at a request's first decision, so
a request that waits is counted once. ``a_wbb_wait_quiet`` checks the quiet
outcome.

Once the conflict engine has started or a draw has been taken, the decision
no longer waits, and ``o_wbb_claim`` is high until it fires. The miss unit then
keeps one free entry out of every hand-off, so the install that follows still
finds its reservation.

5. Replacement and Install Engine
=================================

5.1 Draw service
----------------

``dbl_repl`` runs the generator ahead into a small queue and presents the
draw for ``i_draw_part`` from the queue head combinationally. ``o_draw_valid``
is low while the queue is empty. ``o_draw_locked`` compares the drawn entry
with every ``i_lock_fptr`` whose ``i_lock_valid`` is set. ``o_draw_empty`` is
set when the partition's bitmap is empty. The ``o_draw_next_*`` outputs give
the same fields for the queue word behind the head, for the same partition,
so a stage can register the candidate it will own after a take in the same
cycle. ``o_draw_next_valid`` is low while the queue holds fewer than two
words.

The draw works from a registered copy of the partition bitmaps with their
region counts and the set bits below each region, and every queue word keeps
its scaled draw for each possible region count, so no multiply or count lies
between ``i_draw_part`` and the candidate. ``o_draw_valid`` is held low for
one cycle after any bitmap change, so no draw uses an old bitmap.

5.2 Metadata
------------

The metadata RAM holds ``{valid, dirty, rptr}`` for each entry. Four entries
share one word and the words are spread over four one-read one-write banks
(``dbl_ram_2p``), so every bank has ``ENTRIES / 16`` (``SETS``) rows and the
clear after reset takes that many cycles. Fewer entries per word would leave
the 128 KB bank at or below the 4,096-bit limit for flops, and more would
leave fewer banks for the two installs that share a maintenance cycle. Each bank
takes a read and a write in the same cycle, so a read waits for a write only
when both use one word.

FPTR bits 1:0 select the bank, bits 3:2 the entry within the word and the
bits above them the row. The table below gives the resulting banks at each
size.

=========  =======  =========  ============  ==================================
Build      Entries  Word bits  Bank words    Storage per bank
=========  =======  =========  ============  ==================================
Full       32,768   72         2,048         32 ``fakeregfile_128x64`` macros
128 KB     2,048    56         128           one ``fakeregfile_128x64`` macro
Formal     16       28         1             flops
=========  =======  =========  ============  ==================================

A command writes back the whole word it read, with only its own entry
changed. While it waits in the read stage, it takes that word from the bank
output, which holds the last read, or from the execute stage once that stage
has written the same word. A read of the word written in the same cycle is
held for one cycle.

5.3 Commands
------------

Commands are processed in order. The table below gives the steps of each.

==================  ============================================================
Command             Steps
==================  ============================================================
RC_INSTALL          Read victim metadata. If valid and dirty, read the victim
                    tag for its address (maintenance read), take a WBB entry
                    (not owned), send ``DC_VICTIM``. Write the victim tag
                    invalid (if valid) and the new tag, with
                    ``o_maint_retire`` in the cycle of the last of these
                    writes. Write the new metadata (dirty if ``write``). If
                    ``write``, send ``DC_WRITE`` with respond. Send ``DC_MARK``.
RC_INVALIDATE       Read metadata of ``fptr``. If dirty, take a WBB entry owned
                    by ``trk`` with ``addr`` and send ``DC_VICTIM``. Write the
                    tag at ``rptr`` invalid with ``o_maint_retire``, clear the
                    metadata, send ``DC_MARK``.
RC_SET_DIRTY        Write metadata ``{1, 1, rptr}``.
Release             Read metadata of ``i_rel_fptr``, write its tag invalid
                    and clear the metadata in the cycle the port takes that
                    write, pulse ``o_rel_done``. No mark, no retire.
==================  ============================================================

Every RC_INSTALL and RC_INVALIDATE is reported once on ``o_resolved_valid``
with its ``seq`` when its victim is resolved. A clean or invalid victim is
resolved when its metadata has been read, and a dirty victim when its WBB entry
is taken, so the victim's address is then in the WBB. Each of these commands
holds a reservation from its decision. A clean or invalid victim returns it
with ``o_wbb_giveback`` in the cycle of its report, and a dirty victim uses
it for its allocation, which the WBB takes in the cycle it is presented.
Reports leave in command order. A command in the read stage is reported there as soon as the command in
the execute stage has been reported, so a clean victim is normally resolved
while the tag writes of the command ahead of it are still going on.

An install whose victim entry is not valid writes only the new tag. Victim
and new tag in the same (skew, way) RAM take two cycles. The tag of a released
entry is not on the pending list of the tag stage, so its metadata stays valid
until the tag is invalid. Every tag that can hit therefore points at a valid
entry whose ``rptr`` points back at the tag.

Two commands share a maintenance cycle when the second one leaves the metadata
read stage in the cycle in which the first one loads its last tag writes and
completes. The second one must be an RC_INSTALL or RC_INVALIDATE whose victim
is clean or invalid, and all tag writes of both must name different (skew,
way) RAMs. Its writes take operations 2 and 3 and ``o_maint_retire`` is 2. It
enters the execute stage with its tag writes done and writes its metadata in
its first cycle there, which is the cycle in which its tags are written, so no
lookup finds a valid tag whose metadata points elsewhere. While commands are
queued, every second clean-victim command is paired, so such a stream needs
one maintenance cycle for two installs.

5.4 Walker lookups and moves
----------------------------

Decision commands, releases and walker lookups take turns at the issue stage.
A relocation move is issued ahead of them once the command queue is empty.
Both ride through the metadata read and execute stages as commands of their
own. The table below gives their steps.

==================  ============================================================
Command             Steps
==================  ============================================================
Walker lookup       Read metadata of ``i_walk_rd_fptr``. If valid, read the tag
                    at ``rptr`` (maintenance read). Answer ``line``, ``addr``
                    and ``dom`` on ``o_walk_rsp_*`` one cycle later.
Move                Read metadata of the entry. If it is valid and its
                    ``rptr`` is the old location, write ``rptr`` to the new
                    location, then write the tag at the new location and the
                    old location invalid in one cycle (the skews differ).
                    Otherwise write nothing. Pulse ``o_move_done``.
==================  ============================================================

Walker answers leave in request order, because the stages are in order. A
move whose entry was released after the engine read it writes nothing, and the
install then takes the way the release left.

5.5 Conflict counters
---------------------

``o_conflict_count`` counts conflict events and is cleared by
``i_conflict_clear``. The per-domain counts sit in a 256-word ``dbl_ram_2p``.
An event reads its word, and the next cycle writes it back plus one. A read
of ``i_dom_cnt_rd_dom`` goes ahead of an increment and is answered two cycles
later. A write in the cycle of a read is forwarded to it. A word counts only
after its bit in a 256-bit valid vector is set, and reset clears that vector,
so the counters are zero after reset without clear cycles.

6. Data Store
=============

``dbl_data`` executes the commands of its three ports in one order, which is
the order of arrival. A command that was already waiting when the command of
another port arrived is taken first. Commands that arrive in the same cycle
are taken install engine, tracker, decision. A tracker's answer therefore
never overtakes an older hit of the same address, and a hit decided before an
install reads or writes its entry before the install does. A decision command
waits behind at most the commands that arrived before it and one command of
each other port that arrived with it. Each port is in order. A ``DC_MARK`` is
reported on ``o_mark_valid`` only when every command taken before it, on any
port, has finished with the data RAMs.

The table below gives the commands.

==================  ============================================================
Command             Action
==================  ============================================================
DC_READ             Read entry ``fptr``, send two response beats OKAY.
DC_WRITE            Merge the pool slot's enabled bytes into entry ``fptr``
                    (a full line needs no read). If ``respond``, send one beat.
DC_VICTIM           Read entry ``fptr`` into WBB entry ``wbb`` (strobes all set).
DC_MARK             Report ``seq`` when all earlier commands are done.
DC_RESPOND          Send the response beats of ``op`` with ``status``.
DC_POOL_TO_WB       Copy the pool slot's beats and byte enables into WBB ``wbb``.
==================  ============================================================

Read beats (``rbeat_t``) from memory bypass the command order. A beat with
``fill`` is written into entry ``fptr`` in the cycle it is taken, so a fill is
complete in the cycle its second beat is taken. A beat with ``forward`` goes
to the response port, and both beats of one response leave back to back. Both
beats of a forwarded response are in the response buffer no more than two
cycles after the second is taken. ``o_rbeat_ready`` depends only on the data
RAMs.

Two 5-bit counts keep forwarded responses behind the command results of
older decisions. ``o_rsp_queued`` is registered every cycle as the number of
answer commands taken so far (``DC_READ``, ``DC_RESPOND``, and ``DC_WRITE``
with ``respond``) plus those presented on the three ports in that cycle.
Because every presented command is taken before any later arrival, these are
the first answers in command order. ``o_rsp_placed`` counts the answer
records placed in the response buffer, which follow the same order. Records
of internal slots are counted in neither. The difference is at most 11
(three ports, four queued, four in the stages and the staging queue), which
``a_answer_span`` checks.

A tracker without waiters releases its entry in the cycle after its last beat
is taken (section 7.4), and a new install may draw the entry from then on. The
data store must therefore write a fill before any later ``DC_VICTIM``,
``DC_READ`` or ``DC_WRITE`` of the same entry. Because a fill beat is written
as it is taken, no fill is pending once its tracker has let the entry go, and
the command path needs no check of its own. An assertion in ``dbl_data``
(``a_cmd_fill_open``) fails when a command of an entry is accepted or issued
while the first beat of its fill is written and the second is not.

The response buffer holds ``RSP_ROOM`` beats, which is the room admission
reserves, so no producer waits for the response port. Responses leave in the
order their records reach the buffer, one record a cycle, forwarded records
first, then command results. A record is loaded straight into the output
register when that is free, or else written into the two-record prefetch FIFO
in front of it. The buffer RAM is written only while it holds records or the
prefetch FIFO is full. A hit read therefore reaches the port three cycles
after it issues when the port is idle, and otherwise its first beat follows
the last beat of the response ahead of it. ``o_rsp_done`` names the slot and
beat count when the last beat of a response leaves the port.

The resources after the decision that other partitions share with a hit are
listed below with the delay each can add to it.

=======================  =====================================================
Resource                 Delay added to a hit read
=======================  =====================================================
Command intake           One cycle for each older command of another port
Command queue            The older commands ahead of it (at most four)
Bank port                One cycle for each fill beat or merged-line write of
                         the same bank in its issue cycle
Response room            None while ``RSP_ROOM`` is reserved at admission
Response port            The beats of the responses placed before it
=======================  =====================================================

A hit cannot pass the records placed before it at the response port. A record
carries no line address, and a forwarded response or a tracker's answer placed
earlier can belong to an older request of the same line, whose response must
leave first (Slice Interface Specification, section 4.1).

7. Miss Entries and Trackers
============================

7.1 State
---------

``dbl_mshr`` holds ``MISS_ENTRIES`` miss entries (40, or 6 at the formal size)
and ``TRACKERS`` trackers (32, or 4). A miss entry holds the primary's slot,
id, opcode, address, partition, the held data entry (if it installed), the
install ``seq`` and a chain of waiting slots in arrival order. At most one
active miss entry has a given address. A tracker holds only the miss entry
it is bound to and that entry's partition. Its index is the ARID.

The entries are split over the modules in the table below.

======================  ======================================================
Module                  Contents
======================  ======================================================
``dbl_mshr_ent``        Search, free entry, entry locks, memory-action
                        arbitration, connection of the modules below
``dbl_mshr_step``       Entry registers and phase steps
``dbl_mshr_wait``       Install marks, resolved victims, write-back waits
``dbl_mshr_read``       Tracker binding, read address, read beats
``dbl_mshr_cmd``        Data store commands, releases, WBB requests
``dbl_mshr_chain``      Waiter chains and replay issue
``dbl_mshr_retire``     Entry retirement and the entry free pulse
``dbl_mshr_resv``       WBB reservation counts, wait lists and hand-off
======================  ======================================================

7.2 Search
----------

The tag stage drives the search from a register in its compare stage. A
search driven in cycle ``c`` is answered on ``i_search`` in cycle ``c + 1``,
and the answer reflects every ``i_dec`` presented up to and including cycle
``c``. The decision stage covers the one decision fired in cycle ``c`` by
comparing with it (an allocation for the same address turns the next
decision into a merge, and a ``DEC_REPLAY_PRIMARY`` squashes the next replay
of that entry). The search matches active miss entries by address alone and
skips the searching replay's own entry.

``o_alloc_ok``, ``o_alloc_ent``, ``o_lock_valid`` and ``o_lock_fptr`` include
the effect of the ``i_dec`` presented in the same cycle, so two decisions in a
row never take the same entry or draw the same data entry. ``o_fill_valid``
marks, from the entry registers alone, the locks of installs whose line is not
yet in place (every phase but ``P_REPLAY``, Clean-Invalidate hits excluded).
It goes to the region walker, which therefore samples it from the second cycle
of its drain. An entry retires
at the end of cycle ``R`` only when no search matched it in cycles ``R - 1``
and ``R`` and its bit of ``i_search_pin`` is clear in cycle ``R``. The tag
stage sets that bit for every entry matched by the search of an operation
that is still on its way to a decision, so every ``DEC_MERGE`` names an
active entry. For a replay it sets ``squash`` when the entry no longer
expects that replay (its ``gen`` is stale because a sibling replay became
primary).

7.3 Memory actions
------------------

A miss entry acts on memory only when every install and invalidation up to
its own ``seq`` has been resolved (``i_resolved_seq`` compared modulo
2^``SEQ_W``) and no WBB entry holds its address. The modulo compare is exact
only while fewer than 2^(``SEQ_W`` - 1) installs and invalidations follow the
entry's ``seq``, and an entry can wait longer than that, for example a
Clean-Invalidate hit on a dirty line whose write-back queues behind others.
Each entry therefore keeps its resolved and marked flags once they are set,
until it takes a new ``seq`` at an allocation or a ``DEC_REPLAY_PRIMARY``.
Its action is a read for an installing or uncached Read or partial Write,
``DC_POOL_TO_WB`` into a WBB entry it owns for an uncached Write or Stash, or
the response for a Clean-Invalidate miss. An installing read also waits until
the WBB entry of its own dirty victim holds the victim's data, because the
fill is written as it arrives and ``o_axi_rready`` must not wait for the data
store's commands.

An installing or uncached Read is answered by forwarding its R beats, which
bypass the data store's command order. It samples ``i_rsp_queued`` when its
decision arrives and reads only once ``i_rsp_placed`` has reached that
sample, so every answer of an older decision, and every answer a miss entry
gave before it, is in the response buffer ahead of its record. The sample
and the compare are in ``dbl_mshr_wait``, and the entry keeps the result once
it is set (``a_wait_ordered_kept``), because the placed count runs on while
it waits. The compare is registered, one cycle after the placement, to keep
the placed count off the AR pick. A new entry compares its own sample with
the placed count of its decision cycle, so with no older answer pending it
is ordered in its first cycle and the AR timing below is unchanged.
``a_order_wait`` checks that the wait ends within 41 cycles of the decision,
not counting cycles with an R beat. Partial Writes do not wait, because
their own replay answers them through the command order.

The entry's own install is included because its victim can be another
domain's dirty copy of the same line. Once that victim is resolved its
address is in the WBB, and the read is issued after the write-back.

A read binds a tracker when its address is loaded into the AR register. The
miss entries that may read form a wait set, and the oldest entry whose
partition passes the tracker quota below takes the lowest free tracker. An
age matrix orders the set. An entry entering the set is younger than every
entry already in it, and entries entering in the same cycle are ordered by
index. An entry whose waits are met in the cycle after its decision loads its
address in that cycle, so its AR is valid two cycles after the decision. The
tracker is freed in the cycle its last R beat is accepted at the port,
whatever the response, and the next load can bind it in the following cycle.
Its next AR handshake can therefore come two cycles after the last beat. The
beat itself waits in the read data register with the entry it looked up at
the port, so a new bind of the tracker cannot redirect it.

The load and the bind are decided in one cycle, from registers wherever the
order allows it:

* An entry in the wait set keeps its read request until it is picked
  (``a_wait_kept``), so the age-matrix pick over the set uses only the set,
  the matrix, the entries' partitions and the registered quota.
* An entry whose waits are met in this cycle (its victim resolved by this
  cycle's pulse) takes part only in a lowest-index pick among the entering
  entries, and that pick is used when no entry of the set passes the quota.
* The read request of an entry takes no field of the decision in the same
  cycle. A replay primary arrives only while its entry replays
  (``a_primary_replaying``), never in ``P_WAIT``.
* Each entry reads its partition's flag from the four registered quota
  vectors, and the bind of the previous cycle selects among the four
  results.
* The pick stays one-hot through the AR address, the phase step of the
  entry and the count of the bound partition, which takes its current
  value, one more or one less.

An assertion (``a_pick_reference``) compares every load with a pick over all
requests at once. The resolution of each entry is also registered a cycle
ahead. Victims resolve one ``seq`` per pulse in command order, so the next
pulse always carries the ``seq`` after the last one resolved
(``a_resolved_step``). Each entry keeps one flag for resolved without a pulse
and one for resolved by the next pulse, and the pulse only selects between
them.

Partition ``p`` may bind a tracker while its bound trackers ``T[p]`` are
below ``MAX[p]``, at least one tracker is free, and either ``T[p] < MIN[p]``
or the free trackers exceed the sum over all partitions of
``max(MIN[q] - T[q], 0)``. The test is registered from the counts of the
previous cycle. Beside it three corrected tests are registered: one for the
partition that binds, and one for every other partition after a bind from
below and from above the binding partition's minimum. After a bind the
registered partition of that bind selects among them. A free in the previous
cycle is counted before the registers. Each of the four tests is computed
for no free, for a free in its own partition, and for a free in another
partition at or below its minimum or above it. The free tracker's partition
selects among the three free cases whatever the handshake, and the free flag
only chooses between that result and the no-free case at the register input,
because the flag follows the data store's ready for the beat in the read data
register. The test in use is thus exactly the rule on the current counts
(``a_quota_exact``), except in the cycle after a change of a maximum and the
two cycles after a change of a minimum. A partition below its minimum is never
held off by the binds of other partitions while a tracker is free.

Read beats are registered at the port together with the miss entry bound to
their ARID, so the entry lookup and the fill address start from registers.

A WBB entry issues its AW only when no older WBB entry holds the same
address and no miss entry of that address has a read in flight or presented.
The last condition covers a write-back that a younger install queues while
the read waits for its AR handshake or its data. An uncached write also
waits until its whole line is in the entry. A victim entry presents its AW
as soon as it is allocated, and its beats follow on W as the data store
copies them in. The entry joins the W order when its AW is loaded, each beat
is read from the buffer once it is filled, and no beat leaves before the AW
of its burst has been taken, so W follows AW per entry and the W order is
the AW order.

The marks (``i_mark_seq``) remain in use where the tag writes of an install
must be visible or its data commands finished:

* The waiters of a full-line Write replay once its install is marked, so their
  lookups find the new tag and their reads the written data.
* A Clean-Invalidate hit answers once its invalidation is marked, so the tag
  is invalid before the response leaves.

7.4 Replay and retirement
-------------------------

A Read primary (installing or uncached) whose entry has no waiters retires at
the end of the cycle in which ``dbl_data`` takes its last R beat. Its chain
must be empty, no replay of it may be in flight, no decision may name it in
that cycle, and the search rule of section 7.2 applies. The install engine
wrote the tag before the read was issued, and the fill completes in the data
store in the same cycle, so the entry lock drops with the retirement. A read
whose last beat carries an error on an installed entry keeps its miss entry
to release the data entry.

Every other entry follows the rule below. When the primary has answered (a
read's forwarded beats taken by ``dbl_data``, a partial write's fill written),
waiters replay in chain order through admission. A partial-write primary
replays its own slot first, so it never retires with its last R beat. A
replay that returns ``DEC_REPLAY_DONE`` leaves the chain.
``DEC_REPLAY_PRIMARY`` makes the replay the new primary, bumps the entry's
``gen`` and restarts the chain after it, so later replays in flight return
``DEC_REPLAY_SQUASH`` and stay in the chain. An entry retires when its
primary is done and its chain is empty.

One replay a cycle is issued, picked round-robin among the entries with a
waiter to offer. The pick reads registers only. A decision that makes the
picked entry's replay its primary in that cycle cancels the issue, and no
other entry's replay issues in that cycle.

A retiring entry pulses ``o_ent_free_valid`` in the next cycle with the
partition it was charged to. At most one entry retires in a cycle. A read
retiring with its last beat goes first, and the other candidates wait.

On a read error the entry asks for a release of its data entry, answers a
Read primary MEM_ERR through ``rbeat`` forwarding, and replays its waiters
with ``err``. A partial-write primary replays its own slot first, with
``err``. A primary that installed and then waited on a WBB entry whose write
is answered with an error is failed the same way: it answers MEM_ERR, its tag
and data entry are released before its waiters replay with ``err``, and an
assertion (``a_err_released``) checks that no entry retires holding a failed
install. The waiters of a failed install start to replay only with the
release's ``i_rel_done`` (``a_release_first``), so a walker replay that looks
the line up never meets the released tag.

The error flag that the waiters replay with belongs to the entry. Only an
allocation (``DEC_ALLOC`` or ``DEC_WBB_WAIT``) clears it
(``a_alloc_err_clear``). A waiting request that replays with it is answered
MEM_ERR as section 4.6 gives, including one that joined after the error
arrived, while a walker operation replays without it and becomes the new
primary. An entry that replays after an error is in ``P_REPLAY`` like any
other, so it takes that ``DEC_REPLAY_PRIMARY`` or ``DEC_REPLAY_WBB_WAIT``
(``a_primary_replaying``). The new primary keeps the flag, and once it is
answered its waiters replay with the flag ORed with its own error, so the
requests behind a walker operation are still answered MEM_ERR. Only a walker
slot becomes the primary of an entry whose flag is set
(``a_err_primary_walker``).

7.5 Write-back reservations
---------------------------

``dbl_mshr_resv`` counts the free WBB entries (``free_r``) and the
reservations outstanding (``resv_r``) and keeps ``resv_r <= free_r``, so an
allocation made against a reservation always finds a free entry. Any free
entry serves any reservation, so the replay record needs only a flag. The
table below gives what moves the counts.

=================================================  ==========  ==========
Event                                              ``free_r``  ``resv_r``
=================================================  ==========  ==========
``dec.wbb_take``                                               +1
Hand-off to a waiter                                           +1
WBB allocation (victim or uncached write)          -1          -1
B handshake                                        +1
``dec.wbb_drop`` or ``i_wbb_giveback``                         -1
Uncached write failed by a write-back error                    -1
=================================================  ==========  ==========

The last row is counted a cycle late, from a registered vector, because
several entries can fail on one B response. ``o_wbb_avail`` is registered. It
is ``free_r - resv_r`` after the events of the cycle, and 0 while any
operation waits or is about to join a list.

A decision of kind ``DEC_WBB_WAIT`` or ``DEC_REPLAY_WBB_WAIT`` puts its miss
entry in phase ``P_RESV`` and at the tail of one of two lists. Walker
operations, recognized by ``i_slot_internal[dec.slot]``, have their own list,
and the other list holds miss entries in decision order. Both are
``MISS_ENTRIES`` deep. A hand-off is made when a list holds an entry and
``free_r`` exceeds ``resv_r`` plus the reservation presented in the same cycle
and ``i_wbb_claim``. It goes to the head of the walker list, or else to the
head of the miss list. Because the decision sees no entry while anything
waits, nothing else can take the one handed off. At most one hand-off is made
per cycle, and none in a cycle in which a partial write's read beat uses the
link port of the chains.

The handed entry pushes its own slot to the front of its chain, as a partial
write does after its fill, and starts replaying. Its first replay carries
``o_replay_wbb``, admission copies it into ``req.wbb_held``, and the decision
then proceeds with the reservation already made. Requests to the address that
arrived while it waited stay in its chain and replay after it, as section 7.4
gives. A held replay is never squashed, because no other replay of the entry
can be decided ahead of it, and ``a_wbb_held_kept`` checks this.

The assertions of ``dbl_mshr_resv`` cover the counts (``a_resv_bound``,
``a_free_count``, ``a_alloc_reserved``, ``a_take_room``, ``a_avail_waiting``),
the lists (``a_list_unique``, ``a_list_count``, ``a_list_room``) and the
hand-off (``a_handoff_listed``, ``a_walk_first``, ``a_miss_order``).
``dbl_mshr_step`` checks that a hand-off names an entry in ``P_RESV``
(``a_handoff_waiting``), and ``dbl_mshr_wbb`` that a reserved allocation is
never refused (``a_alloc_taken``, ``a_req_granted``).

8. Miss Budget
==============

At the port rate of 0.5 lines per cycle, 32 trackers allow each read to hold
its tracker for at most 64 cycles, and 40 miss entries allow each read miss
to hold its entry for at most 80 cycles. The figures below were measured on
the layout build with Verilator 5.052 by ``t5_miss_budget`` (seed 1), which
sends random read misses with clean victims from four domains to memory that
returns the first R beat 60 cycles after the AR. The monitor
(``dv/tb/dbl_trk_mon.sv``) counts the read misses decided in the steady-state
window. In this run admission still granted at most ``TRACKERS`` entry
credits, so no more than 32 miss entries were in use.

The table below gives the life of a read miss, phase by phase, in cycles.

===================================  ========  ========
Phase                                Mean      Maximum
===================================  ========  ========
Admission grant to decision          6.8       15
Decision to AR handshake             4.1       6
AR handshake to last R beat          63.2      68
Last R beat to entry free pulse      2.0       2
Admission grant to entry free pulse  76.0      83
Entry free pulse to next allocation  7.5
Tracker last R beat to next AR       10.3
===================================  ========  ========

The tracker is held for 62.8 cycles on average, within the 64 that the port
rate allows, and 25.5 trackers were bound on average (31 at most). The entry
life of 76.0 cycles stays under the 80 that 40 entries allow. The stream
carried 0.404 lines per cycle, because 30.7 entry credits were held on
average against the 32 that admission granted. The rate therefore follows
the credit count until admission grants all 40 entries.

An installing read waits four cycles from its decision to its AR handshake,
not two, because it waits until its own victim is resolved, and for a dirty
victim until the victim's data is in the WBB. Without that wait a fill from a
memory faster than the install engine could overwrite the victim before its
read-out. An uncached read, whose victims are all older, loads its address
in the cycle after its decision.

The all-dirty stream (``dirty_miss_stream``, seed 1, layout build, full-line
writes with 60 cycles of write latency) carries 0.188 lines per cycle against
the 0.198 of the interface specification. While the buffer is full, a miss
waits in its miss entry until a B response frees an entry for it. A
write-back entry is busy for 69 cycles, 2 from its allocation to the AW
handshake and 67 from the AW to the B handshake, because the beats are
copied in after the AW. 13.0 of the 16 entries are busy on average, and the
other 3.0 are reserved but not yet allocated, which at this rate is about
16 cycles from the hand-off to the allocation. In that time the replay
passes the replay register, admission and the index, tag and decision stages,
and the install engine then reads the victim's metadata and its tag before
it allocates. An entry is thus held for about 85 cycles, where the
specification allows the write round trip plus 16 (81 cycles at a round trip
of 65).

The table below gives the entry's phases in that stream before and after the
install engine and buffer changes of sections 7.3 and 9.4, in cycles.

=====================================  ======  =====
Phase                                  Before  After
=====================================  ======  =====
Allocation to AW handshake             7       2
AW handshake to B handshake            65      67
Allocation to B handshake              72      69
Entries busy, mean of 16               12.0    13.0
Stream, lines per cycle                0.167   0.188
=====================================  ======  =====

In ``t3_wbb_wait_bound`` (seed 1, layout build) the longest wait of a miss
for a WBB entry from its decision was 694 cycles against a bound of 767, and
the median wait 561.

9. Unit Details
===============

9.1 Admission
-------------

``dbl_ingress`` connects the six modules listed in the table below and holds
little logic of its own.

======================  ======================================================
Module                  Contents
======================  ======================================================
``dbl_ingress_pool``    Request port, burst check, free list, slot table and
                        pool data RAM
``dbl_ingress_queue``   Partition queues, same-address order and the slot of
                        each grant
``dbl_ingress_replay``  Replay register and one replay buffer per partition
``dbl_ingress_credit``  Miss-entry counts ``H[p]``, free entries and quota test
``dbl_ingress_arb``     Partition eligibility, weighted round-robin and
                        response room
``dbl_ingress_out``     Admission record, output register and skid register
======================  ======================================================

``dbl_ingress_credit`` takes at most one charge a cycle (``i_charge_valid``
with ``i_charge_onehot``), the grant of a new request or of an internal
operation, and returns the partitions that may take an entry (``o_quota_ok``)
and whether an internal operation may take one (``o_int_ok``). The sum of
unmet minimums is registered a cycle ahead from the held counts and a
registered copy of the minimums, with the returns of that cycle added. The
charge of that cycle is taken off only when its partition was below its
minimum, so the sum in use is never below the true one, which
``a_reserve_safe`` checks. The minimums and maximums are copied into
registers at the unit border, so a write reaches the quota one cycle later,
and shared entries wait for two cycles after the copy of a minimum changes.

A partition offers its replay first, then an internal operation charged to
it, then its queue head. A partition with a replay or an internal operation
is eligible in ``dbl_ingress_arb`` whatever its quota, room and
``i_part_blocked``, and each such grant takes one of the partition's tokens.
A partition is eligible for a new request when its queue holds one, its head
is not blocked by the same-address order, its quota allows an entry, the
response room of its head is available and ``i_part_blocked`` is low for it.
``i_part_blocked`` is set for the partitions in ``i_part_hold``, for all
partitions while ``i_adm_stop`` is high, and for the partitions at or above
their minimum while an internal operation waits for an entry. A key refresh
therefore stops new requests only, and replays and internal operations keep
their partitions' turns.

The request port leaves ``WALK_SLOTS`` pool slots to the walker (4, or 1 at
the formal size). ``o_req_ready`` falls when no more than the walker's unused
share is free, because requests that wait in their queues during a refresh
would otherwise fill the pool and stop the walk. The port allocates the
lowest free slot and the walker the highest, and both are registered from the
same free vector, so they differ whenever both are ready. A free count and a
count of walker slots are kept as registers beside the free vector.

The table below gives the ports added for the walker and the refresh.

=====================  =========  ============  ===========================================
Port                   Direction  Width         Description
=====================  =========  ============  ===========================================
``i_part_hold``        in         PARTITIONS    No new request of these partitions
``i_adm_stop``         in         1             No new request of any partition
``o_ingress_idle``     out        1             Every credit returned, nothing at the
                                                output, no replay offered (registered)
``i_walk_op_valid``    in         1             Internal Clean-Invalidate offered
``o_walk_op_ready``    out        1             A walker slot is free (registered)
``i_walk_op_addr``     in         ``addr_t``    Line address
``i_walk_op_dom``      in         ``dom_t``     Domain
``o_walk_op_done``     out        1             Pulse, one internal slot released
``o_slot_internal``    out        POOL_SLOTS    Slots that hold internal operations
=====================  =========  ============  ===========================================

Each partition queue is first in, first out, so a blocked head holds back its
own partition only. Weighted round-robin interleaves grants and starts its
search after the partition last granted a shared miss entry. A grant that
takes an entry reserved by its partition's minimum, or a replay, which takes
none, leaves the search start where it is. While every shared entry is busy,
a partition at or above its minimum is eligible for a new request only in the
cycle one frees, so a start moved by the grants in between would give every
shared entry to the lowest-numbered waiting partition. A partition keeps
unused grants of a round until no eligible partition has any left. A
partition waits when it offers a replay or an internal operation, or when its
head is not blocked by the same-address order, it is below its entry limit
and neither ``i_part_hold`` nor ``i_adm_stop`` applies to it. A waiting
partition that holds grants is passed over by fewer than ``PARTITIONS``
shared grants made while it is eligible, which ``a_bypass_bound`` of
``dbl_ingress_arb`` checks.

The search takes the eligible partitions in this order: those with grants
left at or after the search start, the others with grants left, the rest at or
after the start, and then the rest, each group by partition number. The order
depends on registers only, so ``dbl_ingress_arb`` forms it as a matrix of
partition pairs ahead of eligibility, and a grant is one masked reduction of
the eligible partitions (``a_pick_order`` compares it with four lowest-first
searches). The same-address blocked bit of each queue head is a register of
``dbl_ingress_queue``, loaded from the head that the partition has in the
next cycle (``a_head_blocked``). The response room and its flags are formed
for each kind of grant and selected by it. Eligibility is registered one cycle ahead, so an
entry return takes effect one cycle late and a change of a maximum two
cycles late. Apart from the quota rule of the interface specification,
admission grants only while at least one entry is free, so a minimum raised
at run time never takes the count past ``MISS_ENTRIES``. A skid register behind ``o_adm_req`` keeps
``i_adm_ready`` out of the arbitration path.

A replay buffer is refilled in the cycle after its replay is granted, so one
partition admits at most one replay every two cycles. Replays of other
partitions fill their own buffers meanwhile.

9.2 Index stages
----------------

The output buffer writes the second stage's lookup into the slot at its write
pointer in every cycle that the stage is valid, and ``i_ready`` moves only the
pointers and the count. This keeps the tag stage's late ready off the data
enables. A commit with no active key set copies the
shadow set as it stood before that cycle, and ``o_gen_reseed`` pulses in the
first cycle that ``o_gen_key`` shows the new key.

9.3 Tag stage
-------------

``dbl_tag`` holds the lookup control, the decision stage registers, the draw
candidate and the pending list, and connects the four modules listed in the
table below.

==================  =========================================================
Module              Contents
==================  =========================================================
``dbl_tag_ram``     Way RAMs, RAM clear and maintenance port
``dbl_tag_cmp``     Compare stage with pending and maintenance forwarding
``dbl_tag_conf``    Conflict engine (relocation and conflict choice)
``dbl_tag_dec``     Decision outcome, output records, output registers and
                    ``seq``
==================  =========================================================

A tag is busy only when it is valid and its entry equals a busy entry of the
pending list. A generator output is taken only when everything else the
install needs is free, so a blocked output never consumes one. An empty
partition is recognized before a conflict and is not counted as one. A
decision may fire in a maintenance cycle, because its compare registers saw
the pending entry retired in that cycle. It is stale only from the following
cycle. The RAM read address and ``o_ready`` depend on whether the decision
fires, because a held compare-stage operation must read its sets again.

``dbl_tag_cmp`` compares each maintenance write word with the request and the
pending list once, and a way written in the cycle takes the results of its
last write in place of those of its RAM word. Each way also compares its own
entry with the two entries that the decision makes busy, and the hit is
removed when the hit way matches one of them. The hit flag therefore waits
neither for the forwarded word nor for the hit entry select. Assertions check
both against a compare of the selected word (``a_match_select``,
``a_hit_taken``).

9.4 Install engine
------------------

``dbl_repl`` holds the command queue, the issue stage, the metadata read
stage and the victim resolution reports, and connects the four modules listed
in the table below.

==================  =========================================================
Module              Contents
==================  =========================================================
``dbl_repl_draw``   Generator queue and partition draw
``dbl_repl_meta``   Metadata banks and their clear after reset
``dbl_repl_exec``   Execute stage, maintenance registers, WBB allocation,
                    data command queue and walker answers
``dbl_repl_count``  Global and per-domain conflict counters
==================  =========================================================

A command that arrives while the command queue is empty is issued to the
metadata read in the same cycle. The next command's metadata read overlaps
the current command's tag writes. A metadata write is forwarded into a
command already read from the same word.
A release holds the execute stage until its metadata is cleared, one cycle
after its tag write is loaded when the port is ready. A dirty victim's tag
read is loaded in the cycle the command enters the execute stage, when the
maintenance port is free and the command ahead loads no operation in that
cycle. The WBB entry is taken two cycles later, ``DC_VICTIM`` is sent in
that cycle and the tag writes are loaded with it. The buffer holds the
victim's address from the next cycle, one cycle before the tag write takes
effect, so the victim's address is in the WBB before its tag becomes
invalid. ``DC_MARK`` leaves in or after the cycle of the last tag write.
When the mark is the only work left, it is moved to a one-entry register
and the command leaves the stage. The register pushes its mark ahead of
every later data command and holds off the next allocation until it has
done so, so the data commands stay in order. An install with a dirty victim
and a write thus holds the execute stage for four cycles. The
pairing test of section 5.3 compares the read stage's metadata, after
forwarding, with the first command's operations of the same cycle, and it
needs no change of the command order, the resolution reports or the marks.

9.5 Data store
--------------

One command is taken per cycle across the three ports. ``DC_WRITE`` always
reads its entry and writes the merged line two cycles later. A mark is
reported two cycles after its command issues. Fill beats go first on their
bank, so ``o_rbeat_ready`` is low for at most one cycle at a time. The
response buffer keeps one record per response, and forwarded responses take
its write port ahead of command results, which wait in a four-entry staging
queue. A record whose slot is set in ``i_slot_internal`` is dropped before
the staging queue, because an internal operation holds no response room. Its
slot waits in a vector and is reported on ``o_rsp_done`` with zero beats in
the next cycle without a port completion, lowest slot first.

9.6 Miss entries and trackers
-----------------------------

An entry holds a data entry while it is active and installed it, or while it
serves a Clean-Invalidate hit. After ``DEC_REPLAY_PRIMARY`` the lock moves to
the new entry, and no new replay is issued until the squashed ones have
returned. A partial-write primary replays its own slot first, from the head of
its chain. The link of that slot is written in every cycle in which one of its
read beats is presented, before the data store takes the beat, so the beat
handshake does not reach the link array. A hand-off uses the same link write
port, so it waits for a cycle without such a beat. The written slot and link
are formed for the beat's entry and for the handed entry apart, and the kind
of the beat selects between them (``a_handoff_no_beat``). Waiters replay with
``err`` whenever the primary was answered MEM_ERR or the entry's flag is set
(section 7.4), and an installed data entry is released before they replay. An
uncached write takes a WBB entry only in a cycle without an install-engine
allocation. An entry counts only victim entries of its address as dependencies
and compares them with the install engine's allocation address. An owned WBB
entry always has its owner's address, no other miss entry of that address is
active while it is busy, and its owner waits for it through its own flag.

The tracker quota counts bound trackers per partition in registers
(``held_r``) beside a free count, and the registered quota test is computed
from them with the sum of unused minimums. The AR pick and the bind take
the registered and late parts of their inputs apart, as section 7.3 gives.
Each unused minimum is registered (``gap_r``) from the count that ``held_r``
takes next, so a written minimum reaches the reserve sum one cycle after the
count tests of its own partition.
The free count is subtracted in the same adder tree as the unused
minimums, and the three margins that the quota versions need (the free
count at least the reserve, above it, and at least two above it) are read
from the sign and low bits of that one result. The free of a tracker at the port
(``rlast`` accepted) reaches only the busy vector, the counts and the select
in front of the quota registers.

The free-entry search for the decision is a tree over ``MISS_ENTRIES``
padded to a power of two.

The table below gives the path of a freed tracker to its next AR, in cycles
from the last R beat at the port.

=====  ==========================================================
Cycle  Step
=====  ==========================================================
0      ``rlast`` accepted, busy bit, counts and quota selected
1      Tracker free in ``busy_r``, quota registers count it, bind
2      ``o_axi_arvalid`` from the AR register, handshake
=====  ==========================================================

9.7 Registers and region walker
-------------------------------

``dbl_csr`` decodes an access in its setup cycle and registers the read data
and PSLVERR, so every access ends in its first access cycle. A read of
``CNT_DOMAIN_CONFLICTS`` sends ``o_dom_cnt_rd_valid`` in the setup cycle,
drops ``o_apb_pready`` for the access phase and raises it in the cycle after
``i_dom_cnt_rsp_valid``, with the answer as read data. An answer one to four
cycles after the read therefore gives one to four wait states.
``CNT_CONFLICTS`` reads ``i_conflict_count`` from the replacement unit, and
``CNT_REFRESHES`` counts ``i_events.refresh``. ``o_refresh_cmd`` pulses in
the cycle after a ``COMMAND`` write with bit 0 set. ``STATUS.REFRESH_BUSY`` is
also set while the pulse is high, because the sequencer leaves ``S_IDLE`` only
in the next cycle and a read can be set up in between. ``IRQ_STATUS.KEY_REQUEST``
is set in every cycle in which ``i_key_request`` is high, so a clear while
the request stays high has no effect.

The partition minimums and maximums leave as registers (``o_part_min``,
``o_part_max``) to both admission, which applies them to miss entries, and AR
issue in ``dbl_mshr``, which applies them to trackers. A write is refused
unless every maximum stays from 1 to ``TRACKERS`` and the minimums sum to at
most ``TRACKERS - 1``, which ``a_quota_bounds`` and ``a_min_sum`` check.

The region walker (``dbl_csr_walk``) receives the regions that a legal
``PART_REGIONS`` write removes, with the writing partition, and the
``i_walk_all`` pulse, which queues all 16 regions. A queued region waits in a
bitmap until the walker is idle and ``i_clear_done`` is high, and the lowest
waiting region is walked next. The walk of a region steps through the states
in the table below.

===========  =============================================  =======================================
State        Work                                           Leaves when
===========  =============================================  =======================================
``IDLE``     Picks the lowest waiting region                A region waits and the clear has ended
``DRAIN``    Holds admission of the removing partition      No install in flight names an entry of
             (none for a refresh walk)                      the region, checked in a registered
                                                            compare
``SCAN``     Asks ``dbl_repl`` for each entry in            The last entry is asked for
             ascending order, and queues each valid line
             as an internal Clean-Invalidate
``FINISH``   Waits for lookups, queued lines and issued     Nothing is outstanding
             operations
===========  =============================================  =======================================

``DRAIN`` waits only for installs whose line is not yet in place. An install
whose line is in place is seen by the scan, and its
Clean-Invalidate joins the chain of the line's miss entry behind the requests
already there, so a chain that keeps growing does not hold the walk.

Lookups in flight and lines waiting for admission share four places, so a
lookup answer always finds room and at most four lookups are outstanding.
Operations are counted from their handshake to ``i_walk_op_done``. An
operation that replays after a memory error of its line is decided by lookup
and not answered MEM_ERR (section 7.4), so it is done only once its own copy
is cleaned.
``o_walk_busy`` and ``STATUS.WALK_BUSY`` are high while a region waits or is
walked. A ``PART_REGIONS`` write that adds a region in that set returns
PSLVERR. A region removed again while it is walked is queued once more, and a
refresh walk also queues the region being walked, so such a region is walked
twice. The table below gives the walker's ports.

=====================  =========  ============  ===========================================
Port                   Direction  Width         Description
=====================  =========  ============  ===========================================
``i_remove_valid``     in         1             Legal ``PART_REGIONS`` write in its access
                                                phase
``i_remove_regions``   in         REGIONS       Regions the write clears
``i_remove_part``      in         ``part_t``    Partition written
``i_walk_all``         in         1             Pulse, walk all regions
``i_fill_valid``       in         MISS_ENTRIES  Miss entry installs, line not in place
``i_fill_fptr``        in         ``fptr_t``    Entry installed, per miss entry
``o_walk_rd_*``        out                      Entry lookup, valid/ready
``i_walk_rsp_*``       in                       Lookup answer in request order
``o_walk_op_*``        out                      Internal Clean-Invalidate, valid/ready
``i_walk_op_done``     in         1             Pulse, one operation completed
``o_part_hold``        out        PARTITIONS    Partition held in ``DRAIN``
``o_walk_regions``     out        REGIONS       Regions waiting or walked
``o_walk_busy``        out        1             Walker busy
=====================  =========  ============  ===========================================

10. Conflict Model
==================

The rate of conflicts is estimated with a buckets-and-balls model of the tag
store (``dv/model/buckets.py``), after section 4.1 of *MIRAGE: Mitigating
Conflict-Based Cache Attacks with a Practical Fully-Associative Design*. Each
set of a skew is a bucket of ``USABLE_WAYS`` places, and each data entry holds
one line. The model first installs a line in every data entry. Every later
install draws one set in each skew at random and picks the set with more
invalid usable ways, or either one at random on a tie. It then takes a data
entry drawn at random from all entries, frees the tag of the line held there
and writes the new tag into the picked set. An install that finds both sets
full is a conflict and leaves the state as it was, as the slice serves it
uncached. Copies of the cache run side by side in NumPy arrays, one install
per copy at each step.

The table below gives installs per conflict in steady state with the random
tie-break, from seed 1 with 256 copies. Each copy first makes two installs per
data entry that are not counted. The full size runs half as many installs as
the 128 KB size to stay under a minute.

==============================  ====  ===========  ==========  ============  ========
Geometry                        Ways  Installs     Conflicts   Per conflict  Run time
==============================  ====  ===========  ==========  ============  ========
32,768 entries, 2 x 2,048 sets  10    49,999,872   677,965     73.7          18 s
32,768 entries, 2 x 2,048 sets  9     49,999,872   7,980,234   6.27          20 s
2,048 entries, 2 x 128 sets     10    100,000,000  1,341,852   74.5          27 s
2,048 entries, 2 x 128 sets     9     100,000,000  15,880,879  6.30          17 s
==============================  ====  ===========  ==========  ============  ========

Each row is printed by ``python3 dv/model/buckets.py --geometry G --ways W``,
with ``--installs 5e7`` at the full size (G is ``full`` or ``layout``). With
8 lines per set on average, section 4.2 of the paper reports a spill about
once every 4 throws at 9 ways, 60 at 10 ways and 8,000 at 11 ways. The model
gives 7,834 at 11 ways (128 KB size, 2 x 10^7 installs), close to the paper,
but conflicts are about 20% rarer at 10 ways and 35% rarer at 9 ways than the
paper's figures, which are rounded. Freeing the victim's tag before the skew
choice (``--remove-first``) changes the 128 KB figures only to 75.6 at 10 ways
and 6.36 at 9 ways, so the order of the two steps does not explain the
difference. Installs here count every miss that tries to install, conflicts
included. With the
skew-1 tie-break (``--tie-skew1``) the model gives 92.7 and 91.6 installs per
conflict at 10 ways at the 128 KB and full sizes, and 6.42 at 9 ways at the
128 KB size.

The slice's own conflict rate is compared with these figures once conflict
eviction is built (test ``conflict_rate``).

