======================================
Dibbler-LLC Slice Protocol Models
======================================

1. Models
=========

Three Murphi models check the ordering, replay and flow-control protocol of
the slice at the smallest sizes at which requests collide. Each request takes
a miss entry at admission and gives it back at its decision when it hits or
merges. A miss keeps the entry until its last waiter has passed the
decision, binds one of the trackers (its ARID) only while its memory read is
outstanding, and reserves a write-back buffer (WBB) entry before it draws a
victim. ``dv/murphi/dbl_msg.m`` follows the messages between the decision
stage, the miss entries, the install engine, the WBB and memory, with each
step taken atomically, and holds memory errors and the walker's
Clean-Invalidates. ``dv/murphi/dbl_admit.m`` follows the same messages
with two partitions, the quotas on miss entries at admission and on trackers
at AR issue, response room, the region walker and the order in which freed
trackers and WBB entries are handed out. ``dv/murphi/dbl_pipe.m`` follows the
two-stage tag decision of ``doc/design.rst`` section 4 cycle by cycle, with
the compare and decision registers, the pending list, the install engine
steps, the registered miss-entry search and its pin, the registered
candidate and its lock flag, the WBB reservation and the data store's command
queue.

``make model`` compiles each ``dv/murphi/*.m`` with rumur and
``gcc -std=c11 -O2 -mcx16 ... -lpthread`` and runs it under a 300 s limit. A
model passes when the verifier exits with status 0. The models keep idle
fields undefined, so two states that differ only in dead data are one state.

Each model runs a bounded sequence of requests. When every request has been
answered and the slice is idle, a restart rule returns to the start state, so
a finished sequence is not reported as a deadlock. In ``dbl_msg.m`` and
``dbl_pipe.m`` the ``liveness`` property then requires that this idle state
can be reached from every reachable state, and rumur's default deadlock check
(stuttering) reports any state with no move. ``dbl_admit.m`` relies on the
deadlock check alone, because every one of its rules but the restart moves a
request, a miss entry or a WBB entry on, so a run with no deadlock reaches the
idle state from every state.

1.1 Runs
--------

The runs were made with rumur v2025.02.02-1, compiled as ``make model``
compiles them. The build machine was shared with other work, so the wall
times vary with its load.

The table below gives the last run of each model, as it stands.
``dbl_admit.m`` and ``dbl_msg.m`` were run with ``--threads 2`` and
``dbl_pipe.m`` with ``--threads 1``. ``dbl_msg.m`` was run on its own
through ``make model`` with ``MODELS`` and ``MODEL_THREADS`` set on the
command line. Every run ended with status 0: no property error, no deadlock
and, where the model has it, the liveness property proved.

===============  ==========  ===========  =========
Model            States      Rules fired  Wall time
===============  ==========  ===========  =========
``dbl_msg.m``    700,295     10,572,123   127 s
``dbl_admit.m``  1,729,018   9,296,434    157 s
``dbl_pipe.m``   408,683     7,583,364    180 s
===============  ==========  ===========  =========

A run of ``dbl_admit.m`` with the three start states of the retry model
searched 3,260,000 states with no error before it was cut down (section
4.2).

2. Message Model
================

2.1 Content
-----------

``dbl_msg.m`` holds the tag store as a pool of tag slots with valid, address,
domain and FPTR, the metadata of each entry (valid, dirty, RPTR), the data of
each entry, the busy flags, the miss entries with their chains, the trackers,
the install engine queue, the WBB with its reservations, and memory. The table below gives the rules and what
each one stands for.

==============================  ============================================================
Rule                            Action
==============================  ============================================================
arrive                          A request (Read, full Write, partial Write or Clean-Invalidate, any address and domain) takes a miss entry credit and enters the decision stage.
walker issues                   The walker takes a miss entry credit and sends a Clean-Invalidate of any filled copy (address and domain) to the decision stage. It is never answered on the response port and completes instead.
issue replay                    A miss entry whose primary has answered sends its next waiter to the decision stage.
decide                          The oldest item in the decision stage merges, hits, allocates, installs, goes uncached, waits for a WBB entry, replays or is squashed. An install, a Clean-Invalidate hit and an uncached write reserve a WBB entry first. A port request's replay behind a failed access is answered MEM_ERR, and a walker operation's replay is decided by lookup.
write-back entry handed         A free WBB entry is reserved for a primary that waits for one, and the primary enters the decision stage again.
engine resolve victim           The install engine reads the victim's metadata. A dirty victim or a dirty invalidated line fills the reserved WBB entry, and a clean or free one gives it back.
engine write tags and mark      The victim tag is written invalid, the new tag and metadata are written, a full Write's data is written and answered, and the command is marked.
miss entry acts on memory       A miss entry whose older installs are marked and whose address is in no WBB entry binds a free tracker and issues its read, fills its reserved WBB entry (uncached write) or answers (Clean-Invalidate miss).
clean-invalidate hit answers    A Clean-Invalidate hit answers once its invalidation is marked and its write-back, if any, has its B response.
memory read response            R data for any outstanding read, in any order, OKAY or an error. The tracker is freed.
write address                   A WBB entry issues its AW when no older entry holds its address.
memory write response           B for any outstanding write, OKAY or an error. An error fails the miss entries of the address that wait for memory, and the owner's chain.
miss entry retires              A miss entry whose primary is answered, chain is empty and replay is out of the pipeline becomes free.
==============================  ============================================================

The slot, entry and WBB parameters of ``decide`` stand for the way, the
generator draw and the entry reserved. An install may take any free slot and any entry that no
tracker holds. A miss may go uncached when no slot is free (conflict) or when
some entry is locked (four locked draws are then possible).

A miss entry carries two error flags. The primary's flag fails the primary
itself, after a read error or when a write it waits for fails. The chain's
flag is set when the primary is answered MEM_ERR, and the port requests of
the chain then replay as MEM_ERR. A walker operation's replay and the
chain's flag follow decisions M12 and M13 (section 6).

2.2 Size
--------

The model is run at the size below. Addresses, domains, entries, slots, miss
entries and WBB entries are scalarsets, and rumur's symmetry reduction is on.

===========================  =========================================
Item                         Size
===========================  =========================================
Requests per sequence        3
Walker operations            1 per sequence, one of the 3 requests
Line addresses               2
Domains                      2
Data entries                 2
Tag slots                    3
Miss entries                 2
Trackers                     1
WBB entries                  2
Decision stage depth         2
Start states                 2
===========================  =========================================

The first start state has every tag invalid, and its three requests may
include a walker operation or not. The second holds one dirty line and keeps
one of its three requests for a walker operation, so that a failed access, a
walker operation and a port request can wait in one chain. A sequence from it
ends without the walker operation only when no filled copy is left. A run in
which the second start state's three requests were all free was stopped by
the 300 s limit after about 1.34 million states.

Data values are version numbers. Memory starts at 0, the write of request
``r`` stores ``r + 1``, the dirty line of the second start state holds a
value of its own, and a failed write leaves a poison value.

2.3 Properties
--------------

The table below lists the properties. A message that a state does not
expect fails an assertion or reads an undefined field, which rumur reports
as an error.

======================================================  ==========================================================
Property                                                Check
======================================================  ==========================================================
Per-address order                                       A response is sent only when every older port request to its address has been answered. A walker operation completes only after them too.
One response per request                                A request is never answered twice.
Read data                                               A read hit returns the value the domain's copy must hold (its last write, or the memory value it was filled with).
Victim and invalidation data                            The data read out for a write-back is the line's last written value.
Memory sees earlier write-backs                         When read data returns OKAY, no write-back of the address that was owed at the reader's decision is still pending.
Clean-Invalidate                                        On an OKAY response, no write-back of the address carrying the domain's data and owed at its decision is still pending.
Walker operation                                        When a walker operation completes, the copy it was issued for is no longer valid and no write-back of that copy's data is left in the slice. Memory has therefore taken the data, or the write failed and left poison.
MEM_ERR behind a failed access                          A port request that waited in the chain of a miss entry when its access failed, or that joined the entry afterwards, is answered MEM_ERR. Walker operations in the chain do not change this.
Entry ownership                                         No two valid tags share an entry.
One tag per address and domain                          No two valid, non-busy tags hold one address and domain.
Tag and metadata                                        Every valid tag's entry is valid and points back to it.
One AXI write per address                               No two WBB entries of one address have their AW issued.
WBB reservation                                         Every reserved WBB entry belongs to exactly one waiting miss entry or install command.
Tracker use                                             A tracker is bound only to a miss entry whose read is outstanding.
One miss entry per address                              No two active miss entries hold one address.
Replay order                                            A replay leaves its chain only from the head.
Progress                                                The idle state is reachable from every state, and no state is stuck. Every walker operation therefore completes.
======================================================  ==========================================================

The walker operation's copy is marked when the operation is issued. The
mark follows the copy's data into a victim or invalidation command and into
its WBB entry, and it is gone once the copy is invalid and its write has its
B response. A later copy of the same address and domain is not marked.

The model carries three covers, and a cover that is never hit fails the run.
They are a walker replay behind a failed access that hits its copy, one that
misses, and a port request answered MEM_ERR behind a walker operation that
became the primary after the failure. The last run hit all three.

2.4 Left out
------------

The model takes each step atomically and has no pipeline timing, which
``dbl_pipe.m`` covers. Stash is not modelled, because it behaves as a Write.
A partial write stores a new version instead of merging bytes. There is one
partition, no relocation, no response backpressure and no key swap. The
quotas, response room, the walker's credit and WBB priority and the order of
handing out freed trackers and WBB entries are in ``dbl_admit.m``, and here
any waiting miss entry may take a freed one. The walk itself, its order and
its pause of admission are not modelled. A walker operation is issued at any
time for any filled copy, so it stands for a region walk and a key refresh
alike. With one walker operation per sequence, two walker operations never
share a chain. A walker replay behind a failed access that waits for a WBB
entry is not reached at this size. A run of a copy with a cover for it
searched the same 700,295 states and did not hit it. With one tracker
against two miss entries a miss can wait for a tracker while it holds its
entry. A run with four requests per sequence was stopped by the 300 s limit
after about 6.2 million states with the earlier tracker model, so sequences
of four or more requests are not covered.

3. Pipeline Model
=================

3.1 Content
-----------

``dbl_pipe.m`` follows the two-stage decision of ``doc/design.rst``
section 4. An operation is read in one cycle, compared in the next and
decided from registers in the cycle after, when nothing stalls. The model
fires one rule per clock cycle. The inputs of a cycle are the request
offered, the generator word and one memory event. A cycle runs the steps
below, in this order, against the state at the start of the cycle.

1. The data store executes the head of its command queue (``DC_READ``,
   ``DC_WRITE``, ``DC_VICTIM`` or ``DC_MARK``).
2. The decision made in the previous cycle is presented to the miss entries
   (``i_dec``).
3. The decision fires or holds, using only its compare registers, its search
   result and its candidate. A stale decision can fire only as a merge. An
   install reserves the WBB entry. With none free the miss keeps its miss
   entry without drawing and waits.
4. The install engine works on the oldest pending entry. Metadata read takes
   a cycle with no tag access. A dirty victim's tag read and the tag writes
   are maintenance cycles, and the last tag write retires the entry.
5. A held decision that was read again in the previous cycle reloads its
   compare registers. A held decision in any other maintenance cycle becomes
   stale.
6. The decision's data command register is taken by the data store when the
   engine sent no command in this cycle.
7. The compare stage drives the miss-entry search. When the decision stage is
   empty and its RAM data is from the previous cycle, it moves on and
   registers the way states, the hit FPTR, the search result and the
   candidate with its lock flag.
8. In a cycle without maintenance, the tag RAM reads the sets of a stale
   decision, else those of a held compare-stage operation, else those of a
   new operation (the primary of a miss entry that was handed the WBB
   entry, then a replay, then a new request).
9. Memory answers a read, which frees its tracker, or the write-back. A free
   WBB entry is handed to the oldest waiting miss entry. Miss entries whose
   older installs are marked bind the tracker and issue their reads, and miss
   entries retire.

The compare in steps 5 and 7 replaces the RAM data of every way written in
the cycle with the written tag, and counts the pending list as it stands
after the cycle. The way states are invalid, occupied (claimed, busy or
another line) and hit. The decision takes the lowest invalid of the four ways.

The table below gives the stalls in the model. They are the stalls of
``doc/design.rst`` section 4.3 except a full ``o_rcmd`` register and a
missing candidate (section 3.5).

=================================  ===========================================================
Stall                              Model
=================================  ===========================================================
Data command register full         A hit holds while the register is full and not taken.
Pending list full                  An install holds, and its candidate is not taken.
Locked candidate                   The candidate is taken and the next word is registered with its lock flag. After four locked draws the miss goes uncached.
WBB entry reserved                 An install whose WBB entry is taken fires as a wait: the miss keeps its miss entry, draws nothing and replays when the entry is handed to it.
Tracker busy                       A miss entry ready to read waits for the tracker.
Maintenance cycle                  No RAM read. A held decision becomes stale, and a compare-stage operation waits for a read.
Stale decision                     No fire except a merge. The sets are read again ahead of the compare stage, and the compare registers are reloaded in the next cycle.
=================================  ===========================================================

The table below gives the forwards. They are those of ``doc/design.rst``
section 4.4, and the model has no other.

====================================  ==========  ===========================================================
Source                                Into        Effect in the model
====================================  ==========  ===========================================================
Install firing in the cycle           Compare     The claimed way is occupied.
Same                                  Compare     A hit on the drawn entry becomes occupied.
Maintenance write in the cycle        Compare     The written tag replaces the RAM data, and the retiring pending entry no longer counts.
Decision fired as the operation       Decision    ``DEC_ALLOC`` or ``DEC_REPLAY_PRIMARY`` of the same address turns a new request into a merge.
enters the decision stage
Same                                  Decision    The installed entry locks an equal candidate.
====================================  ==========  ===========================================================

A miss entry retires only when no search matched it in this cycle or the one
before and the decision stage does not pin it. The pin is set for the miss
entry of the decision's search result, searched or forwarded, from the second
decision cycle until the decision fires. A clean or free victim gives its WBB
entry back at the metadata read, and a dirty victim fills it at its tag read.

3.2 Size
--------

The model is run at the size below.

======================  ===================================================
Item                    Size
======================  ===================================================
Requests per sequence   3
Opcodes                 Read, full Write
Line addresses          2
Domains                 2
Skews x sets x ways     2 x 1 x 2
Data entries            2
Miss entries            2
Trackers                1
Pending list entries    2
WBB entries             1
Data command queue      4
Start states            3
======================  ===================================================

The first start state has every tag invalid. The second holds line (A0, D0)
dirty in entry 0, way 1 of skew 0. The third adds line (A1, D1) clean in
entry 1, way 0 of skew 0. Without the warm starts three requests cannot reach
a hit that holds or a dirty victim of another line.

3.3 Properties
--------------

The table below lists the properties.

=========================================  ================================================================
Property                                   Check
=========================================  ================================================================
Serial result, miss entries                In every cycle in which a decision can fire, it merges exactly when a miss entry of its address is active after the decision presented in that cycle, and into that miss entry.
Serial result, tags                        In every such cycle in which it is not stale, its hit and hit FPTR, and its lowest invalid way, equal those formed from the tag RAM and the pending list of that cycle.
R1, read data                              A ``DC_READ`` finds the entry holding its own line.
R1, write data                             A write hit's ``DC_WRITE`` finds the entry holding its own line.
Victim read-out                            A ``DC_VICTIM`` finds the entry holding the victim line.
Fill order                                 A fill is never written while a ``DC_VICTIM`` of its entry is queued.
No shared claim or draw                    An install never claims a valid or claimed way and never draws a locked or busy entry, and no two pending entries share a way or an entry.
Entry ownership                            No two valid tags share an entry.
Miss-entry use                             An allocation takes a free miss entry, and a merge names an active miss entry of its address. At most one miss entry per address is active.
WBB reservation                            An install holds the WBB entry from its decision to its metadata read or victim tag read, and a primary replayed with a handed entry finds no copy of its line.
Per-address order                          As in section 2.3.
Progress                                   As in section 2.3.
=========================================  ================================================================

3.4 Reach
---------

The model carries a ``cover`` statement for every stall and forward that it
reaches at the size of section 3.2, and a cover that is never hit fails the
run. The covers are the data command stall, the locked redraw, the uncached
miss after four locked draws, the dirty victim tag read, a decision firing
in a maintenance cycle, a held decision becoming stale and being reloaded,
the five forwards, an install waiting for the WBB entry, the entry handed to
a waiting miss, and a read waiting for the tracker.

Three stalls are not reached at that size, because two line addresses allow
only two installs in flight. Two more runs were made with the covers of
these stalls added. The table below gives them.

==============================  ==========  ==============================================================
Change from section 3.2         States      Result
==============================  ==========  ==============================================================
One pending list entry          357,916     No property error. The full pending list is reached. A reload with a maintenance write and a compare-stage operation waiting for its re-read are not.
Three trackers, cold start      223,033     No property error. None of the three is reached.
==============================  ==========  ==============================================================

To show that the model notices a missing forward or stall, each one was
removed in turn from a copy of the model and run at the size of section 3.2.
The table below gives the first property each copy failed.

==========================================================  ===================================================  ==========
Removed                                                     First failure                                        States
==========================================================  ===================================================  ==========
Claimed way of an install firing in the cycle               decision sees every older tag write (invalid way)    2,402
Busy victim entry of an install firing in the cycle         decision sees every older tag write (hit)            2,682
Maintenance write into the compare stage                    decision sees every older tag write (invalid way)    23,198
Stale decision after a maintenance cycle                    decision sees every older tag write (invalid way)    22,378
Tracker of the decision fired as the operation moves on     decision sees every older tracker change             2,564
Lock of the entry drawn as the operation moves on           two installs draw one entry                          2,377
RAM data of the previous cycle to move on                   no error                                             406,024
Search pin                                                  no error                                             406,024
==========================================================  ===================================================  ==========

The table was made with the earlier tracker model, before the WBB
reservation and the tracker binding at AR issue were added, and was not run
again. The last two rows never act in the model. A compare-stage operation can only
miss a maintenance write when it is held through a maintenance cycle and the
decision ahead of it is reloaded in a second maintenance cycle, which takes
two installs in flight and two held operations at once. A merge never holds,
so it fires in its first decision cycle, where the search match of the cycle
before already keeps its tracker. Neither rule is checked by this model, and
decisions PD3 and PD4 (section 6) are not checked either.

3.5 Left out
------------

Clean-Invalidate, partial writes, uncached writes, write errors and
relocation are not in this model, so the busy and lock forwards of a
Clean-Invalidate hit are not checked. Uncached service is one memory event,
and it reserves no WBB entry. A waiting miss is handed the entry in the cycle
it frees, so a new install cannot take it first, and walker operations are
left to ``dbl_admit.m``.
The data store's command queue and response buffer are not modelled, so the
wait of a Read answered from memory for the answers of older decisions
(interface specification, section 8.2) is checked only in simulation
(``order_hit_before_miss``, ``order_hit_before_uncached`` and
``order_random_fast_memory``).
The WBB holds no data. A tracker replays one waiter at a time, so the squash
of later replays is only in ``dbl_msg.m``. There is one partition, so the
candidate is always ready and the stall for a missing candidate is not
reached. ``o_rcmd`` is never full. There is one set per skew, so every line
indexes the same two sets, and the install takes the lowest invalid of the
four ways instead of choosing a skew. The start way of the interface
specification, section 5.3, is not modelled. It changes only which invalid
way is taken, after the claims of older installs have been removed from the
way vector. ``RC_SET_DIRTY`` takes effect in the decision cycle.

Three miss entries with the warm starts ran past the 300 s limit in the
earlier tracker model, during the liveness check, so three new requests in
flight at once are checked only from the cold start of that model. Four
requests per sequence and three line addresses were not run.

4. Admission Model
==================

4.1 Content
-----------

``dbl_admit.m`` holds the two partition queues, the miss-entry credits of
admitted requests, the decision stage with the search result each request
registered when it entered, the response room, one tag per data entry with
its busy flag, the miss entries with their chains, victims, tracker binding
and WBB reservation, the WBB, and memory. The table below gives the rules and
what each one stands for.

====================================  ==============================================================
Rule                                  Action
====================================  ==============================================================
arrive                                A Read, full Write or Clean-Invalidate of any address and partition joins its partition queue.
walker issues                         The walker queues a Clean-Invalidate of a valid line, which is never answered on the port.
admit                                 The oldest queued request of a partition takes response room and a miss-entry credit under the partition's quota, and enters the decision stage, searching the miss entries and the WBB.
walker admit                          A walker operation takes a credit under no maximum, while the free miss entries exceed the unused minimums.
issue replay                          A miss entry whose primary has answered and whose fill is written sends its next waiter.
decide                                The oldest item merges or hits, giving its credit back, or turns its credit into a miss entry and becomes a primary, which reserves a WBB entry or waits for one.
write-back entry granted              A free WBB entry goes to a waiting primary, which then draws its victim or invalidates.
resolve victim                        The victim's metadata is read, and a dirty victim's address and data enter the reserved WBB entry.
write tags                            The new tag is written, and a full Write is answered.
clean-invalidate hit writes           The line is invalidated, and a dirty line enters the reserved WBB entry.
clean-invalidate miss answers         A Clean-Invalidate miss answers once the write-backs it waits for are written.
read address                          A read binds a tracker under the partition's tracker quota and issues its AR.
read data                             The R data answer the primary and free the tracker.
memory write                          A WBB entry is written to memory and its B returns.
write-back entry retires              A written WBB entry that a search had matched is freed after that decision.
miss entry retires                    An answered miss entry with an empty chain becomes free.
====================================  ==============================================================

The miss entry, entry and WBB parameters of ``decide`` stand for the free
miss entry, the generator draw and the free WBB entry. Quotas use partition 0
with minimum 1 and maximum 1 and partition 1 with minimum 0 and maximum 2, so
both the maximum and the reserved minimum can refuse a tracker. At admission
a partition may hold its maximum plus the one miss entry that trackers lack.
A freed tracker goes to the oldest waiting read that its partition's quota
allows, and a freed WBB entry to a waiting walker operation first and then to
the oldest waiting primary. Each rule of the design that the model checks has
a constant switch. Section 4.5 gives the property that fails when it is
removed.

4.2 Size
--------

The model is run at the size below. Addresses, entries, miss entries and WBB
entries are scalarsets. Each sequence starts with one dirty line of one
partition and a write-back of the same address from the other partition
waiting in the WBB, as left by earlier requests. The walker case and the
line-as-victim case need both. The starts with only one of them, which the
retry model also ran, are left out, because with them the search of the
states took about 770 s on one thread.

======================  ====================================
Item                    Size
======================  ====================================
Requests per sequence   3, one of them a walker operation at most
Line addresses          2
Partitions              2, one domain each
Data entries            2
Miss entries            3
Trackers                2
WBB entries             2
Decision stage depth    2
Response room           2 requests
======================  ====================================

4.3 Properties
--------------

The table below lists the properties besides per-address order, one response
per request and read-hit data, which are checked as in section 2.3.

=====================================================  ==============================================================
Property                                               Check
=====================================================  ==============================================================
Memory data                                            When no write-back of an address is owed, memory holds the data of the write-back created last in decision order.
Memory sees earlier write-backs                        As in section 2.3.
Clean-Invalidate                                       As in section 2.3.
Merge target                                           A merge names an active miss entry of its address.
WBB wait target                                        A Clean-Invalidate miss waits only on a valid WBB entry of its address.
One miss entry per address                             No two active miss entries hold one address.
Entry ownership                                        No two miss entries hold one data entry, and no draw takes an entry another miss entry holds.
WBB reservation                                        Every reserved WBB entry belongs to exactly one miss entry.
Miss-entry quota                                       A partition holds at most its maximum plus the spare entries, walker operations aside, and the free entries cover every unused minimum.
Tracker quota                                          A partition holds at most its maximum of trackers, and the free trackers cover every unused minimum.
Tracker minimum                                        A partition below its tracker minimum with a read ready finds a tracker free.
Bounded wait, trackers                                 A read waiting for a tracker is never passed by a younger read that its partition's quota lets through.
Bounded wait, WBB                                      A request waiting for a WBB entry is passed only by a walker operation or an older request.
Progress                                               No reachable state has no move.
=====================================================  ==============================================================

The sequences are finite, so a wait without bound cannot show as a cycle.
The bounded-wait properties are checked instead: when no younger request
passes a waiting one, its wait is bounded by the older waiters and the time
memory takes to answer them.

4.4 Left out
------------

Partial writes, Stash, uncached service, conflicts, locked draws and memory
errors are not in this model, and ``dbl_msg.m`` covers them. A read's data is
taken from memory at its AR, and its R data only answer it, so the
overtaking read of decision M6 and the one-write-per-address check are left
to ``dbl_msg.m``. Each data entry has one tag, so set conflicts and way choice
are not modelled. A miss entry sends one replay at a time. Responses are one
beat, and room is counted in requests. Replays and walker operations are not
admitted ahead of new requests, and the weighted turns are not modelled, so
every order of the two is explored. While a walker operation waits for its
credit, other partitions are not held back. The walk itself, its order and
its pause of the partition's admission are not modelled. The search is
registered as a request enters the decision stage. Key refresh is not in the
model, so the rule that a refresh holds only new requests is not checked. The liveness property was dropped and
progress rests on the deadlock check (section 1), because the liveness check
took as long again as the search of the states.

4.5 Rules removed
-----------------

The table below gives, for each rule, the constant that removes it and the
property that then fails. Every run used one thread and the model before it
was cut down, with its three start states and its liveness property. Runs of the other switches
(``WALKER_FIRST``, ``ENTRY_PIN``, ``WBB_PIN``, ``WRITEBACK_ORDER``,
``ANSWER_ORDER`` and ``MIN0`` = 2) were started but not finished on the
overloaded machine, so their failures are not shown.

=================  ==========================================================  ==========================================================  =======
Constant           Rule removed                                                Property that fails                                         States
=================  ==========================================================  ==========================================================  =======
``QUOTA_ENTRY``    Partition minimum and maximum on miss entries at admission  Miss-entry quota (free entries cover every unused minimum)  174,517
``QUOTA_TRACKER``  Partition minimum and maximum on trackers at AR issue       Tracker quota (free trackers cover every unused minimum)    263,422
``OLDEST_FIRST``   A freed tracker or WBB entry goes to the oldest waiter      Bounded wait, trackers                                      146,378
=================  ==========================================================  ==========================================================  =======

5. Cases Found
==============

5.1 Case P1: stalled decision misses a maintenance write
---------------------------------------------------------

Case P1 was found by the model of the earlier single-stage decision, in
which a stalled decision re-read its sets in every stalled cycle and a cycle
with maintenance had no lookup. A decision that stalled in a maintenance
cycle therefore kept a snapshot taken before the tag writes of that cycle,
while the pending entry that covered those writes retired at the end of the
cycle. In the next cycle the decision saw neither. The model failed
"decision sees every older tag write" and, with that check removed, "two
installs claim one location".

The table below gives the trace, with cycles counted from the lookup of X.
``X`` is (A0, D0), ``Z`` is (A0, D1) and ``Y`` is (A1, D0). All tags start
invalid.

=====  ==================================================  ==============================================
Cycle  Tag stage                                           Install engine
=====  ==================================================  ==============================================
1      Lookup of Read X                                    Idle
2      X misses, draws entry 1, claims way 0 of skew 0.    Idle
       Lookup of Read Z.
3      Z merges into X's tracker by forwarding. Lookup     Metadata read of entry 1 (free)
       of Read Y, whose snapshot shows every way invalid.
4      Y draws entry 1, held by X's tracker, and stalls.   Maintenance cycle: writes X's tag into way 0,
       No re-read, because of the maintenance cycle.       retires the pending entry
5      Y draws entry 0 and claims way 0 again, since its   Idle
       snapshot shows way 0 invalid and the pending list
       is empty.
=====  ==================================================  ==============================================

The table below gives the case for a directed test.

==========  =======================================================================
Item        Case P1
==========  =======================================================================
Stimulus    Formal size, relocation off. Keys are chosen so that X and Y index the same set in the skew each one picks, and so that Y's first draw is X's entry and its second draw is a free entry. Read X, a request that keeps the decision stage busy for one cycle (Z, a second read of X's address from another domain), then Read Y, on consecutive request beats with the tag pipeline otherwise idle.
Expected    Y installs in the next invalid way of the set. X's tag stays valid, X is filled and answered, and a later Read X hits its own data.
Seen        Y claims X's way and writes its tag over X's. X's entry is left without a tag, and a later Read X misses. In the same window a stale tag whose entry was drawn as a victim can be hit, which is the R1 failure.
==========  =======================================================================

In the two-stage decision a held decision becomes stale in a maintenance
cycle and is read again and reloaded before it fires (``doc/design.rst``
section 4.3). Without that rule the two-stage model fails in the same way
(section 3.4). The same spacing with the stall caused by a full pending list
or a full data command register must be covered too, and the test can sweep
the gap between X and Y from 0 to 4 beats.

5.2 Case P2: merge into a forwarded tracker that retires
---------------------------------------------------------

Case P2 was found while the model followed an earlier reading of the
two-stage decision, in which the tracker search is driven in the read stage
and only trackers matched by a search are pinned. An operation two stages
behind an allocation then learns of the new tracker only by forwarding. If
the operation between them holds, the tracker can answer and retire while
the forwarded merge waits, and the merge names a free tracker. The model
failed "decision sees every older tracker change" with three trackers, cold
start. The merge in the last cycle of the trace names a free tracker, so the
request is never answered.

The table below gives the trace. ``X`` and ``Z`` are the same line (A1, D0),
``Y`` is (A0, D1), and all tags start invalid.

=====  ==================================================  ==============================================
Cycle  Tag stage                                           Install engine and memory
=====  ==================================================  ==============================================
1      Read X                                              Idle
2      Compare X. Read Y.                                  Idle
3      X misses, installs entry 1 in way 0 and allocates   Idle
       tracker 2. Compare Y, whose candidate is entry 1
       and is locked by forwarding. Read Z, whose search
       finds no tracker. X's allocation is forwarded
       into Z, which will merge into tracker 2.
4      Y takes the locked candidate and holds. The next    Metadata read of entry 1 (free)
       word is entry 1 again.
5      Y holds on a second locked draw.                    Maintenance: X's tag written, entry retired
6      Y holds, and registers entry 0 (not locked).        ``DC_MARK`` of X, X's tracker issues its read
7      Y installs entry 0 in way 1. Compare Z: way 0       Read data for X. X is answered and tracker 2
       hits X's line.                                      retires, because no search matched it.
8      Z merges into tracker 2, which is free.             Idle
=====  ==================================================  ==============================================

``doc/design.rst`` section 4.4 closes the case twice over. The search is
driven in the compare stage, so it already covers every decision but the one
fired in the cycle the operation moves on, and that decision can only be
forwarded into an operation that reaches the decision stage in the next
cycle. A merge never holds, so it fires there, and a tracker allocated one
cycle before cannot have retired. The pin of a forwarded tracker therefore
never acts in the model. A run without it at three trackers, cold start, gave
no error. The pin is still needed if a merge can ever hold, for example on a
full credit return.

The table below gives the case for a directed test.

==========  =======================================================================
Item        Case P2
==========  =======================================================================
Stimulus    Formal size, relocation off, at least three trackers free. Keys are chosen so that X and Y index the same sets and Y's first three candidates are X's entry. Full-line Write X (or a Read whose memory answers at once), Read Y of another address, then Read Z of X's line, on consecutive request beats. Sweep the gap between Y and Z from 0 to 3 beats and the memory latency of X from its minimum up.
Expected    Z hits X's line (serial result), or merges into X's tracker while it is active and is answered after X.
Seen        In the earlier reading, Z merges into a tracker that has retired and is never answered. The design of section 4.4 gives the expected result.
==========  =======================================================================

5.3 Message model
-----------------

``dbl_msg.m`` with miss entries, one tracker bound at AR issue and the WBB
reservation found no case: its search ended with no property error and no
deadlock (section 1.1). While the model was changed, two readings had to be
settled, which decisions AD5 and AD6 give: a decision that finds no WBB
entry still takes its miss entry, and its primary is decided again with a
new lookup when an entry is handed to it. ``dbl_pipe.m`` also found no case
with the reservation stall and the tracker wait, and every cover, including
the new ones, was hit. With walker operations and decisions M12 and M13 the
search of ``dbl_msg.m`` also ends with no error (section 1.1).

To show that the model notices the case of a walker Clean-Invalidate behind
a failed access, two rules were planted, each in a copy of the model, and
each copy was run with one thread at the size of section 2.2. The table
below gives the first property each copy failed. The trace length counts the
rules fired after the start state, and rumur's breadth-first search makes it
the shortest.

====================================================================  ========================================================  =======  =====
Planted rule                                                          First failure                                             States   Trace
====================================================================  ========================================================  =======  =====
A walker replay with the chain's error completes without a lookup     a walker operation leaves its copy invalid and in memory  51,807   10
A walker operation that becomes the primary clears the chain's error  a request behind a failed access is answered MEM_ERR      416,263  17
====================================================================  ========================================================  =======  =====

In the first trace, from the warm start with dirty line (A, D0), a Read of A
by D1 misses and installs into the free entry, and the walker issues a
Clean-Invalidate of (A, D0), which joins the Read's miss entry. The read
returns an error, the Read is answered MEM_ERR, and the walker operation
replays with the error and completes while (A, D0) stays valid and dirty. In
the second trace the Read draws the dirty line as its victim, a port
Clean-Invalidate of A by D1 joins behind the walker operation, and the
victim's write fails. The Read fails, the walker operation replays, misses
and completes, and the port Clean-Invalidate is then answered OKAY.

5.4 Admission model
-------------------

``dbl_admit.m`` passes with every rule of the architecture sections 5, 8 and
10 in place: 1,729,018 states with no property error and no deadlock. The cases below come from runs with one rule removed.

Each case below is the shortest trace of one removed rule of the admission
model, written as a directed test. Partition 0 has minimum 1 and maximum 1,
and partition 1 has minimum 0 and maximum 2, each partition holding one
domain.

The table below gives the cases.

.. list-table::
   :header-rows: 1
   :widths: 6 14 40 20 20

   * - Case
     - Rule
     - Stimulus
     - Expected
     - Seen without the rule
   * - A1
     - Tracker quota at AR issue
     - Partition 1 sends two read misses, which bind both trackers. Partition
       0, below its minimum, then sends a read miss. Test
       ``a1_tracker_minimum``: partition 1 (maximum ``TRACKERS``) floods
       read misses of slow memory, and partition 2 (minimum 8, or 1 at the
       formal size) sends that many reads at once. Each must issue its AR
       within 40 cycles and one cycle per read of its acceptance.
     - Partition 1 binds one tracker at most while partition 0 is below its
       minimum, so partition 0's read issues its AR at once.
     - Partition 1 holds both trackers, and partition 0's read, below its
       minimum, waits a full memory latency for one.
   * - A2
     - Walker operation first
     - A write-back of A waits in the WBB, and a full-line Write B evicts the
       dirty line into the second entry, so the WBB is full. A Read that
       misses waits for an entry, then the walker issues a Clean-Invalidate
       of the dirty line B and waits too. Test ``a2_walk_wbb_first``:
       partition 1 streams full-line writes over dirty lines with a 200-cycle
       write latency, and one of its regions holding dirty lines is
       removed. The walk must end within one write round trip and 200 cycles
       per entry of the region.
     - The entry freed by the first B response goes to the walker operation.
     - The freed entry goes to the older Read, and under a stream of dirty
       misses the walk never gets one.

Both tests run in ``make test`` at the builds that ``dv/tests/tests.list``
gives them, and both pass.

5.5 Cases of the retry model
----------------------------

The retry model charged trackers at the decision and retried requests that
found none. That design is withdrawn and the model was replaced by
``dbl_admit.m``. Its cases C2, C4 and C6 to C10 below describe rules that the
admission model keeps (minimum sum, oldest first, the two pins, write-back
order, answer order and the line of a Clean-Invalidate hit as a victim), while
C1, C3 and C5 belong to retries.

Each case below is the shortest trace of one removed rule, written as a
directed test. ``A`` and ``B`` are line addresses, partition 0 has minimum 1
and maximum 1, and partition 1 has minimum 0 and maximum 2, each partition
holding one domain. A dirty line is one left dirty by an earlier full-line
Write.

The table below gives the cases.

.. list-table::
   :header-rows: 1
   :widths: 6 14 40 20 20

   * - Case
     - Rule
     - Stimulus
     - Expected
     - Seen without the rule
   * - C1
     - Quota
     - Partition 0 sends Read A and Read B, both misses, with the slice idle.
     - Read B retries until Read A's tracker frees.
     - Partition 0 holds both trackers, above its maximum of 1.
   * - C2
     - Minimum sum
     - Minimums set to 2 and 0. Partition 1 sends Read A (miss) with the
       slice idle.
     - The minimums are kept below the tracker count, and Read A takes a
       tracker.
     - Read A never takes a tracker and is never answered.
   * - C3
     - Room give-back
     - Dirty A in partition 0. Partition 1 sends Read A and Read B (misses),
       and Read B retries. Partition 0 then sends Read A, with the room
       filled up to the two requests of partition 1.
     - Read A of partition 0 is admitted while Read B of partition 1 is
       parked.
     - Partition 0's Read A waits in its queue for the room held by the
       parked Read B.
   * - C4
     - Oldest first
     - Dirty A in partition 0, and a write-back of A (partition 1) in the
       WBB. Partition 1 sends a full Write B whose install evicts dirty A, so
       both WBB entries are busy. Partition 0 sends Read A (miss), which
       takes a tracker and waits for a WBB entry. After the Write retires and
       the first write-back completes, partition 1 sends Clean-Invalidate B,
       which hits.
     - The freed WBB entry goes to Read A. The Clean-Invalidate takes its
       tracker and waits.
     - The Clean-Invalidate takes the freed entry while Read A keeps waiting.
   * - C5
     - Retry order
     - Dirty A in partition 0. Partition 1 sends Read B and Read A, both
       misses, and Read A retries. Partition 0 then sends Read A.
     - Partition 0's Read A stays queued and is answered after partition 1's
       Read A.
     - Partition 0's Read A hits and is answered first.
   * - C6
     - Tracker pin
     - Dirty A in partition 0. Partition 1 sends a full Write A (miss), and
       partition 0 sends Read A so that its search matches the Write's
       tracker and its decision follows the Write's retirement.
     - Read A merges into the Write's tracker, replays and hits its own line.
     - Read A merges into a free tracker and is never answered.
   * - C7
     - WBB pin
     - A write-back of A in the WBB. Partition 0 sends Clean-Invalidate A,
       timed so that the B response arrives between its search and its
       decision.
     - The Clean-Invalidate answers after the B response.
     - The Clean-Invalidate waits on a free WBB entry and is never answered.
   * - C8
     - Write-back order
     - Dirty Y at address A in partition 0. Partition 1 sends Read B, whose
       install evicts Y. Before Y's address reaches the WBB, partition 0
       sends a full Write A, which misses on the busy tag and installs, then
       Clean-Invalidate A, which hits. A Read A that misses follows.
     - Y's old data is written first, then the Write's data. The Clean-
       Invalidate answers after both, and the Read returns the Write's data.
     - The Write's data is written first and the Clean-Invalidate is answered
       while Y's old data is still queued. Memory ends with Y's old data,
       which the Read returns.
   * - C9
     - Answer order
     - Dirty A in partition 1. Partition 0 sends Read B, whose install evicts
       A. Before A's address reaches the WBB, partition 1 sends Clean-
       Invalidate A, which misses on the busy tag.
     - The Clean-Invalidate answers after A's write-back has its B response.
     - The Clean-Invalidate answers while A's data is still only in the
       slice.
   * - C10
     - Line as victim
     - Dirty A in partition 0. Partition 1 sends a full Write A (installs)
       and Clean-Invalidate A (hits a dirty line). Partition 0 then sends
       Read B, whose install evicts its dirty A before the Clean-Invalidate's
       write-back enters the WBB.
     - Partition 1's data is written first, then partition 0's evicted data,
       which memory keeps.
     - Partition 0's data is written first, and memory ends with partition
       1's data.

Cases C6 and C7 should sweep the decision over every cycle from two before
to two after the last R beat or the B response.

6. Decisions for the Specification
==================================

The models had to settle the points below, which the specification does not
state. Each one should be written into ``doc/design.rst`` or
``doc/interface.rst``. Cases P1 and P2 and decisions M1 to M11 and PD1 to PD9
were found with trackers in the place of miss entries, and they hold for
miss entries alike.

The table below lists the decisions taken in ``dbl_msg.m``.

===  ==============================================================================================================
No.  Decision
===  ==============================================================================================================
M1   While a victim's tag is busy, a new tag of the same address and domain can be installed beside it. The rule "one valid tag per address and domain" counts only tags that are not busy.
M2   A Clean-Invalidate hit of a dirty line answers only when its invalidation has been marked and its write-back has its B response. Without the first condition a fast B could free the entry before its tag is written invalid.
M3   The requests that wait for a write-back are the trackers of its address that have not yet made their memory action (installing Read or partial Write, uncached access, Clean-Invalidate miss). When that write fails, such a tracker answers its primary MEM_ERR, releases its entry as after a read error, and replays every waiter with ``err``.
M4   When a write owned by a tracker fails (dirty Clean-Invalidate hit, uncached write), the primary and every waiter in its chain are answered MEM_ERR, walker operations excepted (M12).
M5   Memory contents after a failed write are undefined. Later reads return them with OKAY.
M6   Write-backs of one address reach memory in the order they enter the WBB. A write-back chosen by a younger install can be written while an older read of the same address from another domain is outstanding, and that read may return either value.
M7   "A later request that reads memory sees every earlier write" is taken in decision order. Every write-back that is owed when the reading request is decided (a dirty victim already drawn, or a WBB entry) reaches memory before the read.
M8   A full-line Write that installs does not wait for a WBB entry of its address, because it never reads memory. Its own later write-back queues behind that entry.
M9   An uncached partial Write is sent as a strobed write and reads nothing. The phrase "installing or uncached Read or partial Write" in ``doc/design.rst`` section 7.3 means an installing partial Write only.
M10  When a waiter becomes the primary of its tracker, the entry held for the previous install is no longer locked. The tracker holds only the entry of its newest install.
M11  One bit of ``gen`` is enough, because every stale replay is decided before any replay issued under the newer value.
M12  A walker Clean-Invalidate that replays behind a failed access is not failed with it. It is decided by lookup like a new Clean-Invalidate of its copy and keeps the miss entry it joined. A hit becomes the entry's primary and cleans and invalidates the copy, and a miss becomes a Clean-Invalidate miss primary.
M13  The chain's error flag stays with the miss entry when a walker operation becomes its primary or waits for a WBB entry, and the walker primary's own error is ORed into it. Only the allocation of a free miss entry clears it. Every port request in the chain when the access failed, and every one that joins the entry before it retires, is answered MEM_ERR.
===  ==============================================================================================================

The table below lists the decisions taken in ``dbl_pipe.m``.

====  ==============================================================================================================
No.   Decision
====  ==============================================================================================================
PD1   A held decision never fires on compare registers formed before a maintenance cycle it held through. It is read again and reloaded first (case P1).
PD2   The pending list is full or not by its state at the start of the cycle. An entry that retires in a cycle frees its place for the next cycle.
PD3   A reload of a stale decision in a maintenance cycle takes that cycle's writes by the compare-stage forward and leaves the decision current.
PD4   The re-read of a stale decision takes the RAM read of its cycle, so the held compare-stage operation needs a read of its own after that cycle before it moves on.
PD5   A held compare-stage operation drives its search in every cycle, maintenance cycles included. Only the search of the cycle in which it moves on is registered.
PD6   The search pin is driven from the decision stage as it stands at the start of the cycle, so it covers the cycle in which the decision fires. The retirement rule has no other exception.
PD7   The data store takes one command per cycle, engine port first. The decision's command register is taken in any cycle in which the engine sends none.
PD8   A reload that turns a miss into a hit drops its candidate without taking it.
PD9   A full-line Write install is answered by the ``DC_WRITE`` that the install engine sends after the tag writes.
====  ==============================================================================================================

The table below lists the decisions taken in ``dbl_admit.m`` and in the
changes of ``dbl_msg.m`` and ``dbl_pipe.m`` for miss entries, trackers bound
at AR issue and the WBB reservation. Section 8 of ``doc/interface.rst`` still
describes tracker credits and has to be rewritten for miss entries.

====  ==============================================================================================================
No.   Decision
====  ==============================================================================================================
AD1   A request takes a miss entry at admission and gives it back at its decision when it hits or merges. A waiter
      holds no miss entry of its own. A miss entry stays charged to the partition that took it until it retires,
      also when a waiter of another partition becomes its primary (as Q2 did for trackers).
AD2   A tracker is bound when the AR issues and freed with the last R beat. It counts against the quota of the
      partition its miss entry is charged to. A miss entry that waits for a tracker keeps its data entry locked.
AD3   A freed tracker goes to the oldest waiting read, by the acceptance order of its primary, among those whose
      partition's tracker quota allows one. A younger read whose partition allows it is never served first.
AD4   An install, a conflict choice, an uncached Write or Stash and a Clean-Invalidate hit reserve a WBB entry at
      their decision, before any victim draw, whatever the line's dirty bit. A clean or free victim and a clean
      invalidated line give it back at the metadata read, and a dirty one fills it.
AD5   A decision that finds no WBB entry to reserve still takes (or, on replay, keeps) its miss entry. It installs
      nothing, draws nothing and consumes no generator output, so a younger request of its address merges
      behind it. When an entry is handed to it, its primary alone is decided again, with a new lookup.
AD6   A primary decided again with a handed entry never hits, because every request of its address waits behind
      it. When its new outcome needs no entry (a conflict served by an uncached Read), it gives the entry back.
AD7   A freed WBB entry goes to a waiting walker operation first, then to the oldest waiting primary. A new
      decision may reserve only while more entries are free than operations wait ahead of it (Q11).
AD8   A walker operation takes a miss entry of its line's partition under no maximum, only while the free entries
      exceed every partition's unused minimum. The maximum of a partition counts its entries less those taken by
      walker operations.
AD9   The entry quota at admission allows a partition its maximum plus the miss entries that trackers lack, so a
      partition at its tracker maximum can still hold decided misses that wait for a tracker.
====  ==============================================================================================================

The table below lists the decisions taken in ``dbl_retry.m``, the model of
the withdrawn retry design. Q7 and Q8 also hold for the slice with miss
entries and are written into ``doc/interface.rst`` section 4.2. Q4, Q6 and
Q9 to Q11 carry over with miss entries in place of trackers.

===  ==============================================================================================================
No.  Decision
===  ==============================================================================================================
Q1   Only a decision that needs a tracker is charged: a miss or Clean-Invalidate that does not merge. Hits, merges
     and replays never retry for the quota.
Q2   A tracker stays charged to the partition that took it until it retires, also when a waiter of another
     partition becomes its primary.
Q3   A younger request that retries behind an older retry of its address does so even when it would hit or merge.
     It gives back its room and blocks its partition like any retry, and it re-enters once the older request has
     decided, without waiting for a tracker.
Q4   A queue head waits while an older request to its address is queued or retrying, in any partition.
Q5   A request counts as waiting for a tracker from its first retry until its decision takes one, including the
     time after it re-enters. Otherwise a younger request ahead of it in the decision stage takes the tracker it
     re-entered for.
Q6   A Clean-Invalidate hit reserves a WBB entry at its decision, as an install does, and a clean line gives it
     back. With none free it takes its tracker, locks its line and waits.
Q7   The line of a Clean-Invalidate hit counts as a victim for the order of memory actions. It is resolved once
     known clean or once its write-back is in the WBB, and younger victims wait for it (case C10).
Q8   Resolving a victim is itself ordered: a victim enters the WBB only after every older victim or line is
     resolved, whatever its address.
Q9   A WBB entry whose B response has returned while a search on its way matched it stays unavailable until that
     decision. A read of its address waits for it, and a Clean-Invalidate miss does not wait on it.
Q10  A tracker without waiters retires with its last R beat, but never before its install has written its tag.
     Replays start only once the fill is in the data store.
Q11  A new primary may reserve a WBB entry only while more entries are free than older primaries are waiting, which
     makes the oldest-first grant hold for decisions as well as for freed entries.
===  ==============================================================================================================
