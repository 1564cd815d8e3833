======================================
Dibbler-LLC Slice Protocol Models
======================================

1. Models
=========

Two Murphi models check the ordering and replay protocol of the slice at the
smallest sizes at which requests collide. ``dv/murphi/dbl_msg.m`` follows the
messages between the decision stage, the trackers, the install engine, the
write-back buffer (WBB) and memory, with each step taken atomically.
``dv/murphi/dbl_pipe.m`` follows the tag pipeline of ``doc/design.rst``
section 4 cycle by cycle, with the pending list, the install engine steps,
the one-cycle-old tracker search and the data store's command queue.

``make model`` compiles each ``dv/murphi/*.m`` with rumur and
``gcc -std=c11 -O2 -mcx16 ... -lpthread`` and runs it under a 300 s limit. A
model passes when the verifier exits with status 0. Both models keep idle
fields undefined, so two states that differ only in dead data are one state.

Each model runs a bounded sequence of requests. When every request has been
answered and the slice is idle, a restart rule returns to the start state, so
a finished sequence is not reported as a deadlock. The ``liveness`` property
then requires that this idle state can be reached from every reachable state,
and rumur's default deadlock check (stuttering) reports any state with no
move.

1.1 Runs
--------

The table below gives the runs made with rumur v2025.02.02-1 on the
8-thread build machine, compiled as ``make model`` compiles them. Each model
was run twice, and the wall time is given for both runs.

===============  ==========  ============  ============  =========
Model            States      Rules fired   Wall time     Result
===============  ==========  ============  ============  =========
``dbl_msg.m``    261,842     1,935,955     22 s, 25 s    no error
``dbl_pipe.m``   113,097     7,770,376     57 s, 83 s    no error
===============  ==========  ============  ============  =========

``dbl_pipe.m`` passes because it contains the fix of case P1 (section 4),
selected by ``SNAP_FORWARD``. With ``SNAP_FORWARD`` set to false the model
fails after a few hundred states.

2. Message Model
================

2.1 Content
-----------

``dbl_msg.m`` holds the tag store as a pool of tag slots with valid, address,
domain and FPTR, the metadata of each entry (valid, dirty, RPTR), the data of
each entry, the busy flags, the trackers with their chains, the install
engine queue, the WBB and memory. The table below gives the rules and what
each one stands for.

==============================  ============================================================
Rule                            Action
==============================  ============================================================
arrive                          A request (Read, full Write, partial Write or Clean-Invalidate, any address and domain) takes a credit and enters the decision stage.
issue replay                    A tracker whose primary has answered sends its next waiter to the decision stage.
decide                          The oldest item in the decision stage merges, hits, allocates, installs, goes uncached, replays or is squashed.
engine resolve victim           The install engine reads the victim's metadata and, for a dirty victim, takes a WBB entry and reads the data out.
engine write tags and mark      The victim tag is written invalid, the new tag and metadata are written, a full Write's data is written and answered, and the command is marked.
tracker acts on memory          A tracker whose older installs are marked and whose address is in no WBB entry issues its read, fills a WBB entry (uncached write) or answers (Clean-Invalidate miss).
clean-invalidate hit answers    A Clean-Invalidate hit answers once its invalidation is marked and its write-back, if any, has its B response.
memory read response            R data for any outstanding read, in any order, OKAY or an error.
write address                   A WBB entry issues its AW when no older entry holds its address.
memory write response           B for any outstanding write, OKAY or an error.
tracker retires                 A tracker whose primary is answered, chain is empty and replay is out of the pipeline becomes free.
==============================  ============================================================

The slot and entry parameters of ``decide`` stand for the way and the
generator draw. An install may take any free slot and any entry that no
tracker holds. A miss may go uncached when no slot is free (conflict) or when
some entry is locked (four locked draws are then possible).

2.2 Size
--------

The model is run at the size below. Addresses, domains, entries, slots,
trackers and WBB entries are scalarsets, and rumur's symmetry reduction is
on.

======================  =====
Item                    Size
======================  =====
Requests per sequence   3
Line addresses          2
Domains                 2
Data entries            2
Tag slots               3
Trackers                2
WBB entries             2
Decision stage depth    2
======================  =====

Data values are version numbers. Memory starts at 0, the write of request
``r`` stores ``r + 1``, and a failed write leaves a poison value.

2.3 Properties
--------------

The table below lists the properties. A message that a state does not
expect fails an assertion or reads an undefined field, which rumur reports
as an error.

======================================================  ==========================================================
Property                                                Check
======================================================  ==========================================================
Per-address order                                       A response is sent only when every older request to its address has been answered.
One response per request                                A request is never answered twice.
Read data                                               A read hit returns the value the domain's copy must hold (its last write, or the memory value it was filled with).
Victim and invalidation data                            The data read out for a write-back is the line's last written value.
Memory sees earlier write-backs                         When read data returns OKAY, no write-back of the address that was owed at the reader's decision is still pending.
Clean-Invalidate                                        On an OKAY response, no write-back of the address carrying the domain's data and owed at its decision is still pending.
Entry ownership                                         No two valid tags share an entry.
One tag per address and domain                          No two valid, non-busy tags hold one address and domain.
Tag and metadata                                        Every valid tag's entry is valid and points back to it.
One AXI write per address                               No two WBB entries of one address have their AW issued.
One tracker per address                                 No two active trackers hold one address.
Replay order                                            A replay leaves its chain only from the head.
Progress                                                The idle state is reachable from every state, and no state is stuck.
======================================================  ==========================================================

2.4 Left out
------------

The model takes each step atomically and has no pipeline timing, which
``dbl_pipe.m`` covers. Stash is not modelled, because it behaves as a Write.
A partial write stores a new version instead of merging bytes. There is one
partition, no relocation, no response backpressure and no key refresh. A run
with four requests per sequence was stopped by the 300 s limit after about
6.2 million states, so sequences of four or more requests are not covered.

3. Pipeline Model
=================

3.1 Content
-----------

``dbl_pipe.m`` fires one rule per clock cycle. The inputs of a cycle are the
request offered, the generator draw and one memory event. A cycle runs the
steps below, in this order, against the state at the start of the cycle.

1. The data store executes the head of its command queue (``DC_READ``,
   ``DC_WRITE``, ``DC_VICTIM`` or ``DC_MARK``).
2. The decision made in the previous cycle is presented to the trackers
   (``i_dec``).
3. The decision stage decides or stalls, using its snapshot of the tags, its
   search result, the pending list and its own previous decision.
4. The install engine works on the oldest pending entry. Metadata read takes
   a cycle with no tag access. A dirty victim's tag read and the tag writes
   are maintenance cycles, and the last tag write retires the entry.
5. The engine's data commands, then the previous decision's data command,
   join the data store queue.
6. In a cycle without maintenance, the lookup stage reads the tags and
   searches the trackers, either for a new item (a replay before a new
   request) or again for the stalled decision.
7. Memory answers a read or the write-back, trackers whose older installs are
   marked issue their reads, and trackers retire.

The decision stalls for a locked draw (one cycle, then a redraw, uncached
after four) and while the pending list is full. These are the only stalls,
and the search forwarding of ``doc/design.rst`` section 7.2 is the only
bypass besides the fix of case P1.

3.2 Size
--------

The model is run at the size below.

======================  =====
Item                    Size
======================  =====
Requests per sequence   3
Opcodes                 Read, full Write
Line addresses          2
Domains                 2
Skews x sets x ways     2 x 1 x 2
Data entries            2
Trackers                2
Pending list entries    2
WBB entries             1
Data command queue      4
======================  =====

3.3 Properties
--------------

The table below lists the properties.

=========================================  ================================================================
Property                                   Check
=========================================  ================================================================
R1, read data                              A ``DC_READ`` finds the entry holding its own line.
R1, write data                             A write hit's ``DC_WRITE`` finds the entry holding its own line.
Victim read-out                            A ``DC_VICTIM`` finds the entry holding the victim line.
Fill order                                 A fill is never written while a ``DC_VICTIM`` of its entry is queued.
Rule 2, tags                               In every way, the view a decision uses (invalid, claimed, busy, or the line with its FPTR) equals the view built from the tag RAM and pending list of that cycle.
Rule 2, trackers                           A new request merges exactly when a tracker of its address is active after the decision presented in that cycle.
No shared claim or draw                    An install never claims a valid or claimed way and never draws a busy entry, and no two pending entries share a way or an entry.
Entry ownership                            No two valid tags share an entry.
Tracker use                                An allocation takes a free tracker, and a merge names an active tracker of its address.
Per-address order                          As in section 2.3.
Progress                                   As in section 2.3.
=========================================  ================================================================

3.4 Left out
------------

Clean-Invalidate, partial writes, uncached writes and write errors are not in
this model. Uncached service is one memory event. The WBB holds no data. A
tracker replays one waiter at a time, so the squash of later replays is only
in ``dbl_msg.m``. There is one set per skew, so every line indexes the same
two sets, and the install takes the lowest invalid of the four ways instead of
choosing a skew. ``RC_SET_DIRTY`` takes effect in the decision cycle.

4. Cases Found
==============

4.1 Case P1: stalled decision misses a maintenance write
---------------------------------------------------------

``doc/design.rst`` section 4.1 states that a stalled decision re-reads its
sets in every stalled cycle, and also that a cycle with maintenance has no
lookup. A decision that stalls in a maintenance cycle therefore keeps a
snapshot taken before the tag writes of that cycle, while the pending entry
that covered those writes retires at the end of the cycle. In the next cycle
the decision sees neither. The model without ``SNAP_FORWARD`` fails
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

The suggested fix, which the model carries as ``SNAP_FORWARD``, writes every
maintenance tag write into the held snapshot of a stalled decision, as
architecture rule 2 requires ("tag writes are forwarded into younger lookups
of the same set"). Holding the decision for one more cycle after every
maintenance cycle in which it stalled, so that it re-reads, also closes the
window. The same spacing with the stall caused by a full pending list or a
missing WBB entry must be covered too, and the test can sweep the gap between
X and Y from 0 to 4 beats.

4.2 Message model
-----------------

``dbl_msg.m`` found no case in the design as specified, once the decisions of
section 5 were taken. The failures seen while the model was built came from
readings of the specification that section 5 settles.

5. Decisions for the Specification
==================================

The models had to settle the points below, which the specification does not
state. Each one should be written into ``doc/design.rst`` or
``doc/interface.rst``.

The table below lists the decisions taken in ``dbl_msg.m``.

===  ==============================================================================================================
No.  Decision
===  ==============================================================================================================
M1   While a victim's tag is busy, a new tag of the same address and domain can be installed beside it. The rule "one valid tag per address and domain" counts only tags that are not busy.
M2   A Clean-Invalidate hit of a dirty line answers only when its invalidation has been marked and its write-back has its B response. Without the first condition a fast B could free the entry before its tag is written invalid.
M3   The requests that wait for a write-back are the trackers of its address that have not yet made their memory action (installing Read or partial Write, uncached access, Clean-Invalidate miss). When that write fails, such a tracker answers its primary MEM_ERR, releases its entry as after a read error, and replays every waiter with ``err``.
M4   When a write owned by a tracker fails (dirty Clean-Invalidate hit, uncached write), the primary and every waiter in its chain are answered MEM_ERR.
M5   Memory contents after a failed write are undefined. Later reads return them with OKAY.
M6   Write-backs of one address reach memory in the order they enter the WBB. A write-back chosen by a younger install can be written while an older read of the same address from another domain is outstanding, and that read may return either value.
M7   "A later request that reads memory sees every earlier write" is taken in decision order. Every write-back that is owed when the reading request is decided (a dirty victim already drawn, or a WBB entry) reaches memory before the read.
M8   A full-line Write that installs does not wait for a WBB entry of its address, because it never reads memory. Its own later write-back queues behind that entry.
M9   An uncached partial Write is sent as a strobed write and reads nothing. The phrase "installing or uncached Read or partial Write" in ``doc/design.rst`` section 7.3 means an installing partial Write only.
M10  When a waiter becomes the primary of its tracker, the entry held for the previous install is no longer locked. The tracker holds only the entry of its newest install.
M11  One bit of ``gen`` is enough, because every stale replay is decided before any replay issued under the newer value.
===  ==============================================================================================================

The table below lists the decisions taken in ``dbl_pipe.m``.

===  ==============================================================================================================
No.  Decision
===  ==============================================================================================================
P1   A stalled decision gets every maintenance tag write of its sets, either forwarded into its snapshot or by a re-read before it fires (case P1).
P2   The pending list is full or not by its state at the start of the cycle. An entry that retires in a cycle frees its place for the next cycle.
P3   Tracker locks and allocation include the decision presented in the same cycle, and the decision stage forwards only its own previous decision.
P4   A tracker retires only when no search matched it in that cycle or the one before and the decision output register does not name it.
P5   A full-line Write install is answered by the ``DC_WRITE`` that the install engine sends after the tag writes.
P6   The data store executes one command per cycle. A command that joins the queue in a cycle executes in a later cycle, and the engine port goes ahead of the decision port.
===  ==============================================================================================================
