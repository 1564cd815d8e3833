===============================
Dibbler-LLC Slice Design Review
===============================

1. Findings
===========

The slice plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan added cases S1 to
S5. Cases P1 and P2 were found by the tag-pipeline model (``doc/models.rst``). Each row gives the failing case, its severity, the fix in the design or the
reason for none, and the test or run that covers it. A test named here is in
``dv/tests/tests.list`` unless the row says it is not built.

The table below lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - R1
     - A younger read or partial write hits the stale tag of a line whose entry
       an older install has just drawn as its victim, and sees or loses another
       line's bytes.
     - high
     - Every tag whose entry is being evicted is busy from the draw until its
       invalidation is written. A busy tag never hits.
     - ``r1_victim_spacing``, tag-pipeline Murphi model
   * - R2
     - A conflict eviction takes the tag of a line whose fill is in flight.
     - high
     - The conflict choice takes only tags whose entry no tracker holds and
       that are not busy. With none left the request is served uncached.
     - ``conflict_eviction`` and ``conflict_uncached`` (formal size)
   * - R3
     - A replayed waiter that misses matches its own tracker and replays for
       ever.
     - high
     - A replay never matches its own tracker. A waiter that misses on replay
       becomes the primary of the same tracker, and later replays in flight are
       squashed and stay in the chain.
     - ``r3_replay_miss``, message Murphi model
   * - R4
     - Merged reads take all response room, and the primary's fill can never be
       answered.
     - high
     - Every request holds room for all its beats from admission until its
       last beat leaves.
     - ``r4_room_backpressure``
   * - R5
     - The walker or a refresh starts before the clear after reset and writes
       back random lines.
     - high
     - The walker and the refresh sequencer start only after the clear. No
       request is accepted before the clear ends and a key set is active.
     - ``walk_reset``, ``refresh_after_reset``, ``reset_first_cycle``,
       ``reset_mid_traffic``
   * - R6
     - A partition takes a credit that has no tracker after a minimum is
       raised.
     - medium
     - Credits plus trackers never exceed the tracker count, and minimums sum
       to at most the tracker count less one (S2).
     - ``partition_min_limit``, ``r6_min_raise``, admission and register
       unit tests
   * - R7
     - A one-region partition redraws a locked entry for ever.
     - medium
     - After four locked draws the request is served uncached.
     - ``locked_redraw`` and ``conflict_locked`` (formal size), tag unit
       test
   * - R8
     - A read waits for a write-back whose response is an error, then fetches
       stale memory with a good response.
     - medium
     - Every request waiting on a write whose response is an error is
       answered MEM_ERR.
     - ``mem_write_err``
   * - R9
     - Domain 2 hits its own copy of X before domain 1's older miss of X is
       answered.
     - medium
     - The tracker search matches the address alone, so the hit waits behind
       the miss.
     - ``two_domains_same_addr``
   * - R10
     - Tracker lifetime limits misses below the port rate.
     - high
     - A primary read is answered from the read beats, and the read issues as
       soon as older victims are resolved.
     - ``miss_stream`` (full size, seed 1): 0.500 lines per cycle, passes
   * - R11
     - Relocation or a full write-back buffer holds the shared pipeline and
       delays every partition.
     - high
     - Relocation holds the tag pipeline while it runs. A full write-back
       buffer no longer holds it, because a request that needs an entry
       waits in its miss entry (interface specification, section 8.5).
     - ``isolation_with_writes`` for the write-back buffer (128 KB, seed
       1: hit p99 62 cycles against 8 alone, listed), ``r11_reloc_isolation``
       for relocation (128 KB, seed 1: hit p99 48 and 46 cycles against 18
       and 16 with relocation off, listed)
   * - R12
     - All-dirty misses are limited to about 0.25 lines per cycle.
     - medium
     - The limit is stated.
     - ``dirty_miss_stream`` (128 KB, seed 1): 0.193 lines per cycle
       against 0.198, listed as a known issue
   * - R13
     - Four rounds per index stage do not fit the clock.
     - medium
     - Six rounds, three per stage, about five gate levels each.
     - ``make synth``
   * - S1
     - A Clean-Invalidate of a dirty line whose entry was just drawn as a
       victim answers before the write-back is queued, so memory is stale
       after the response.
     - high
     - A Clean-Invalidate that misses, and an uncached write, wait until
       every older install has resolved its victim and then for every
       write-back of the address.
     - ``s1_clean_inv_victim``
   * - S2
     - Minimums that sum to the tracker count starve a partition with no
       minimum.
     - medium
     - A write that makes the minimums sum above the tracker count less one
       returns PSLVERR.
     - ``partition_min_limit``, register unit test
   * - S3
     - After reset the slice serves requests under zero keys, with both skews
       indexed alike.
     - high
     - The port stays closed until a key set is active.
     - ``reset_first_cycle``
   * - S4
     - A stream of dirty write misses keeps the write-back buffer full and
       stalls the decision stage for every partition.
     - high
     - A request that needs a write-back entry reserves it at its decision
       and waits in its miss entry when none is free, so the decision stage
       is never held (interface specification, section 8.5).
     - ``isolation_with_writes`` (128 KB, seed 1): p99 hit latency 64
       cycles against 8 alone, listed as a known issue
   * - S5
     - A tenant that keeps one hot line busy stops the region walker from
       ever starting.
     - medium
     - Admission of the partition pauses until the trackers that hold the
       region's entries drain (interface specification, section 8.4).
     - ``walker_hot_line``
   * - P1
     - A decision that stalls through a maintenance cycle keeps tag data older
       than that cycle's writes, while the pending entry covering them
       retires, so it can claim a location an older install has just written.
     - high
     - A decision never fires on tag data read before a maintenance cycle it
       stalled through, and re-reads its sets first.
     - tag unit test (stall across a maintenance cycle), ``dbl_pipe.m``
   * - P2
     - With the tracker search in the read stage and only searched trackers
       pinned, a read that merges behind a request held on locked draws can
       name a tracker that retired meanwhile, and is never answered.
     - high
     - The search runs from the compare-stage register, a merge never holds,
       and every tracker matched by a request in the compare or decision
       stage is pinned until that request decides.
     - tag unit test (cases P1 and P2, ``dv/unit/tag/tag_cases.svh``),
       ``dbl_pipe.m``

2. Miss-Path Findings
=====================

A review of the miss-path rework added cases T1 to T5. Each row gives the
failing case, its severity, the fix in the design or the plan, and the test
or run that covers it with its result on the current design. The parts of
the rework that charge trackers at the decision are not built (section 3).

The table below lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - T1
     - An install draws entry E, which holds dirty line Y. While Y's address
       is still on its way to the write-back buffer, a full-line Write of Y
       misses on the busy tag and installs Y in entry E2, and a
       Clean-Invalidate hit on E2 queues a newer write-back of Y ahead of the
       stale one. Memory is left with the old data.
     - high
     - Every memory action of a tracker, writes included, waits until every
       older victim is resolved, and write-backs enter the buffer in decision
       order.
     - ``t1_victim_rewrite``: passes
   * - T2
     - A tracker retires in the cycle in which a younger request's search
       matched it, and the request then merges into a free tracker and is
       never answered. A write-back entry that retires under a
       Clean-Invalidate's match fails in the same way.
     - high
     - Neither a tracker nor a write-back entry retires while a search that
       matched it is still on its way to a decision.
     - ``t2_retire_race``: passes
   * - T3
     - A miss waiting for a tracker or a write-back entry loses every freed
       one to younger misses, so its wait has no bound while memory keeps
       answering.
     - high
     - A miss waits for a tracker credit in its own partition queue. A
       request that finds no write-back entry waits in its miss entry, and
       a freed entry goes to a waiting walker operation first and otherwise
       to the waiting request decided first (interface specification,
       section 8.5).
     - ``t3_wbb_wait_bound``: every request that waits is granted its
       replay. At the formal size, seed 2, all 298 waits meet the bound of
       section 8.5 and the run passes. At 128 KB, seed 1, 9 of 1,484 waits
       exceed it by up to 2 cycles (455 against 453), listed
   * - T4
     - Requests waiting to retry keep their response room, so a partition
       that sends only hits waits for room held by other partitions.
     - high
     - Planned with trackers charged at the decision, not built. No request
       retries in this release, and a request waits for a credit in its
       queue without room.
     - ``t4_retry_isolation`` (128 KB, seed 1): p99 hit latency 30 cycles
       against 10 alone, listed as a known issue
   * - T5
     - At 0.5 misses a cycle each clean-victim miss takes one lookup and one
       maintenance cycle, so the tag pipeline has no spare cycle, and the
       tracker budget leaves one cycle instead of four. A retry through
       admission idles the tracker for the length of the front pipeline.
     - medium
     - Not built: several installs per maintenance cycle and the parked
       retry (section 3). Memory actions start on resolved victims and a
       tracker without waiters retires with its last R beat, and the budget
       is measured in design section 8.
     - ``t5_miss_budget`` (128 KB, seed 1): less than 0.0005 below 0.5 lines
       per cycle, listed as a known issue. ``miss_stream`` (full size, seed
       1): 0.500, passes

3. Retry Design Findings
========================

The detailed design of trackers charged at the decision (a park buffer beside
the decision stage, re-entry at the tag read, an admission gate on free park
entries) and of the write-back reservation was reviewed before its RTL by a
reviewer who had only the requirements and the changed design. The review
showed that the park buffer as designed cannot keep a freed tracker busy
within the budget of design section 8 and that its shared admission gate
lets one partition's waits delay another partition's hits. That design was
withdrawn and is not built, so trackers stay charged at admission. The
write-back reservation was amended as the table gives and is built in this
release. The tests of its findings run against the design as it is.

The table below lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - U1
     - At the formal size the park buffer has fewer entries than the gate
       keeps free, so admission never opens and every proof holds vacuously.
       A smaller gate loses the fifth retry of six misses in flight.
     - high
     - Design withdrawn. A redesign must count admitted, undecided requests
       exactly.
     - none, not built
   * - U2
     - A request that waited for a write-back entry replays and is served
       uncached (conflict, four locked draws), and its reserved entry is
       never given back. At the formal size two such leaks stop every
       install.
     - high
     - Amended design: a held reservation that its replayed primary does not
       use is given back at that decision. Built with the reservation.
     - ``u2_locked_uncached``, ``u2_conflict_uncached``: pass
   * - U3
     - A parked request keeps set indices across a key swap and installs
       under the old keys, so one address and domain gets two tags.
     - high
     - Design withdrawn. The refresh sequencer, when built, must also wait
       until no request is parked or re-entering.
     - none, not built
   * - U4
     - A Clean-Invalidate hit on a dirty line or an uncached Write finds the
       write-back buffer full and has no reservation path, so the decision
       or the install engine stalls. An entry freed in the cycle a new
       reservation is taken can be handed out twice.
     - high
     - Amended design: every user of an entry reserves it, and a freed entry
       goes to the oldest waiting miss entry before any new reservation.
       Built with the reservation.
     - ``u4a_clean_inv_hit`` (formal size and 128 KB), ``u4b_free_race``,
       ``u4c_uncached_write``: pass
   * - U5
     - A miss waits for an entry and for the write-back of its own address,
       which returns an error. The miss is answered MEM_ERR and also replays,
       giving two responses.
     - high
     - Amended design: a waiting tracker answered MEM_ERR gives up its wait
       or its held reservation. Built with the reservation.
     - ``u5_wb_err_read``: passes
   * - U6
     - A Clean-Invalidate of another domain takes a new tracker although a
       miss to its address is in flight, and answers ahead of it.
     - high
     - Wording only: a Clean-Invalidate that matches a tracker merges, as
       the decision table of design section 4 already orders.
     - ``two_domains_same_addr``, ``clean_inv``: pass
   * - U7
     - A parked request of one partition makes another partition's miss
       retry although that partition is below its minimum.
     - high
     - Design withdrawn.
     - none, not built
   * - U8
     - A hit that waits behind a parked miss of its address blocks every
       request of its own partition.
     - high
     - Design withdrawn.
     - none, not built
   * - U9
     - Three partitions without trackers fill the park buffer, the shared
       gate closes and a fourth partition that only hits gets no grant while
       memory holds its R beats.
     - high
     - Design withdrawn.
     - none, not built
   * - U10
     - A parked request must be in the tag read when the first R beat of the
       freeing tracker arrives, so a registered re-entry decides one cycle
       after the free and the budget becomes 65 cycles a miss (0.492 lines
       per cycle).
     - medium
     - Open. Binding the AXI ID at AR issue to one of more tracker records
       than IDs would let the decision come before the free.
     - ``miss_stream`` (full size, seed 1): 0.500 lines per cycle, passes
   * - U11
     - Every parked miss takes a second lookup, so at 0.5 misses a cycle the
       lookups alone fill the tag pipeline, and blocking the partition
       empties the front end while trackers free.
     - medium
     - Open, with U10.
     - ``t5_miss_budget`` (128 KB, seed 1): less than 0.0005 below 0.5 lines
       per cycle, listed
   * - U12
     - A quota or reservation flag that includes the decision of the same
       cycle forms a combinational loop, and a fill error meets a parked
       request of its address.
     - low
     - Flags are registered and count the decision presented in the cycle
       they are used. The second case has no park buffer to meet.
     - ``make elab``: clean

4. Miss Entry Findings
======================

Trackers charged at admission cap read misses near 0.43 lines per cycle, so
the design now charges a miss entry at admission and binds one of the
trackers, which are the AXI read IDs, when a read's AR is issued. Replays and
walker operations enter within their partition's weighted turn, and every
user of a write-back entry is to reserve it at its decision. The changed
design was reviewed before its RTL by a reviewer who had only the
requirements and the changed design. The miss entries, the trackers and the
turns are built, and so is the write-back reservation. The table below
lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - V1
     - A refresh stops admission and waits for every miss entry, but a
       partial Write's replay after its fill needs a weighted turn, which a
       stopped admission never grants. The refresh and every queue hang.
     - high
     - A refresh holds only new requests. Replays and walker operations keep
       their partition's turns (interface specification, section 6.4).
     - ``v1_refresh_replays`` (formal size and 128 KB): passes
   * - V2
     - A miss to X installs and waits for a tracker behind a write-back entry
       that holds another domain's dirty X. The write-back returns an error,
       the miss is answered with an error and retires, and its tag stays
       valid on an entry that was never filled. A later read of X hits and
       returns the other domain's old line.
     - high
     - A miss that has installed and waits on a failing write-back entry is
       failed like a fill error, and its tag and data entry are released
       (interface specification, section 9).
     - ``v2_wb_err_installed`` (formal size and 128 KB): passes
   * - V3
     - Minimums counted only in miss entries guarantee no tracker. One
       partition's burst holds every tracker, and another partition's
       reserved misses wait a full memory latency for one.
     - high
     - The minimum and maximum apply at AR issue to trackers with the same
       rule as at admission, and the minimums sum to at most the trackers
       less one (interface specification, section 8.2).
     - ``v3_tracker_min`` (formal size, seed 1, and 128 KB, seed 2): the
       tracker rule holds at every AR, and a read of the partition at its
       minimum presents its AR within 4 cycles of the decision that
       installs it at the formal size and 5 at 128 KB, against a bound of
       12. An idle read presents its AR 3 to 4 cycles after its registered
       decision output, where the test allows 2, listed at both. Formal:
       ``a_quota_no_starve`` proved by induction on the read issue unit at
       the formal size (``quota_starve``)
   * - V4
     - A partition streams dirty write misses, so a miss entry always waits
       for a write-back entry. A walker operation on a removed region never
       gets a freed entry, because each goes to the oldest waiting miss, and
       the walk never ends.
     - high
     - A waiting walker operation takes the next freed entry ahead of every
       miss entry (interface specification, section 8.5).
     - ``v4_walk_dirty_stream`` (formal size and 128 KB) and
       ``a2_walk_wbb_first`` (formal size and 128 KB): pass. The walk
       beside a full buffer took 566 cycles against a bound of 808 at the
       formal size and 8,810 against 52,116 at 128 KB.
       ``wbb_walker_first`` (formal size and 128 KB) passes, with the entry
       freed next carrying the walked line in every round.
   * - V5
     - With the buffer full an entry is held from its hand-off through the
       waiting miss's replay, so all-dirty misses run near 0.2 lines per
       cycle, not the 0.25 the plan stated.
     - medium
     - The specification states the all-dirty rate as ``WBB_ENTRIES /
       (T_w + 16)``, 0.198 lines per cycle at a write round trip of 65
       cycles (section 10).
     - ``dirty_miss_stream`` (128 KB, seed 1): 0.193 lines per cycle,
       listed. An entry is held about 83 cycles from its hand-off to its B
       response, against the 81 of the specification.
   * - V6
     - The plan said that writes never take a tracker, which contradicts
       the fetch of a partial Write.
     - low
     - Reworded: full-line Writes and Stashes, uncached writes and
       Clean-Invalidates take no tracker (section 8.2).
     - none, wording

5. Order, Walk and Tag Port Findings
====================================

Three faults of the released slice changed the design. A Read answered from
memory could leave before an older hit of its line, a region walk could wait
forever beside another partition's hot line, and a read-miss stream into a
sparsely filled tag store lost the port rate on the tag RAMs. The changed
design was reviewed before its RTL by a reviewer who had only the
requirements and the changed design. The response order (O rows), the walk's
drain (W rows) and the install way (B rows) are built as fixed below. The
table below lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - O1
     - A partial Write that misses gets a read error. If its MEM_ERR answer
       were built from the R beats, it would leave before another domain's
       older Read hit of the line, because the order wait covers only
       installing and uncached Reads.
     - medium
     - No change. A partial Write is never answered from the R beats. Its
       own replay answers it through the data store's command order, on a
       read error as well (interface specification, section 8.2).
     - mshr unit testbench (a partial Write's read is not held),
       ``mem_read_err``, ``install_read_err``: pass
   * - O2
     - Walker answers are dropped before the response staging queue. Counted
       as placed, one lets the placed count pass an older hit that still
       waits in staging, and a Read miss of the hit's line is answered from
       memory ahead of it.
     - medium
     - Walker answers count in neither the queued nor the placed count.
     - ``random_all_features`` and the order tests: pass. Assertion
       ``a_answer_span`` in every simulation
   * - O3
     - The first specification text made a Read's AR wait for every
       response of an earlier decision, which would hold it about 70 cycles
       behind an unrelated Clean-Invalidate of a dirty line, and gave no
       bound.
     - medium
     - Section 8.2 names the answers that a Read waits for and bounds the
       wait at 41 cycles after the decision, not counting cycles with an R
       beat. The two-cycle AR rule stands when nothing is pending.
     - ``order_hit_before_miss``, ``order_hit_before_uncached``,
       ``order_random_fast_memory``: pass. Assertion ``a_order_wait``
   * - O4
     - The rule that marks a Read as ordered was not given. Set only beside
       the other read waits, a 5-bit difference wraps during a long
       write-back wait and holds the AR for good.
     - low
     - The flag is set in any cycle in which the compare is met and is then
       kept until the read issues.
     - Assertions ``a_wait_ordered_kept`` and ``a_order_wait``
   * - W1
     - A read also waits for write-backs of its line that other domains'
       evictions queue after its decision. With many dirty copies of the
       line the walk's pause outlasts the first bound.
     - medium
     - The bound gains one write round trip for each other domain's copy,
       ``min(255, ENTRIES) * (T_w + 16)`` (section 8.4). A read that
       passed them presented its AR while a write of its line was
       outstanding (section 4.2), so that change was not taken.
     - none, the bound is derived by hand and no test builds many copies
   * - W2
     - A region removed while another walk runs waits for that walk, so a
       bound counted from the register write fails.
     - low
     - The bound counts from the start of the region's own walk, and a
       waiting region does not pause its partition (section 8.4).
     - none, wording
   * - W3
     - The round trips started at the AR and AW handshakes, so a slave that
       holds ARREADY low stretches the pause past the bound.
     - low
     - The round trips of the bound count from the cycle in which the AR or
       AW is presented.
     - none, wording
   * - W4
     - A revision of the text let a read pass younger write-backs of its
       line, which the RTL did not do.
     - low
     - The read-order rule of section 4.2 was kept unchanged.
     - none, wording
   * - W5
     - The walk-start text was wrong when a lower-numbered region is removed
       later and walked first.
     - low
     - Section 8.4 says when a waiting region's walk starts.
     - none, wording
   * - B1
     - A proposed two-cycle wait for a partner install let a Read miss
       retire at its last R beat before its own tag was written. A later
       Read of the line by the same domain then finds neither a miss entry
       nor a tag and installs a second copy.
     - high
     - The partner wait is not built. Measured on a prototype, it gained
       nothing at the top level.
     - ``sparse_miss_stream`` (full size and 128 KB) on the built RTL
   * - B2
     - The budget assumed that new tags spread over both skews, which holds
       only for the random tie-break, and it left out installs whose victim
       and new tag share a RAM. The 128 KB stream has little slack, and the
       skew-1 mode at 8 usable ways less still.
     - medium
     - The start way of section 5.3 is built. The full-size stream meets the
       port rate. At 128 KB locked draws into a one-region partition lower
       the rate, and section 10 gives that partition its own floor, which
       the stream meets. The skew-1 mode and 8 usable ways were not
       measured.
     - ``sparse_miss_stream``: 0.500 lines per cycle at full size, 0.476 at
       128 KB

6. Walker Error Findings
========================

A walker Clean-Invalidate that waited in the chain of a failed memory access
was answered with the chain's error and never looked up, so a region walk or
a key refresh could leave a dirty copy valid. The changed design, in which
such an operation is decided by lookup while the requests behind it keep the
chain's error (interface specification, sections 8.4 and 9), was reviewed
before its RTL by a reviewer who had only the requirements and the changed
design. The table below lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - E1
     - Two domains hold dirty copies of a line in a walked region and the
       first copy's write-back fails. The second copy's operation must still
       write its line back and invalidate it.
     - high
     - Built as proposed. The replay of a walker slot carries no error flag.
     - ``walk_failed_writeback`` (full size and 128 KB): fails on the
       earlier RTL, passes
   * - E2
     - Port Reads of the line that join before and after the second walker
       operation, and one that joins after the error response. The set of
       requests answered MEM_ERR was not defined.
     - medium
     - One error flag for each miss entry. Section 9 states that every
       request joining the entry before it is given back is answered MEM_ERR,
       a walker Clean-Invalidate excepted.
     - ``walk_err_waiters`` (128 KB): fails on the earlier RTL, passes
   * - E3
     - The entry's error flag was to be cleared only by an allocation. An
       entry taken through a write-back entry wait is a fresh allocation too,
       and would answer its requests MEM_ERR with no error.
     - high
     - The flag is cleared by every allocation and kept by a replay primary
       and a replay that waits for a write-back entry. Assertion
       ``a_alloc_err_clear``.
     - ``err_flag_reuse`` (formal size), mshr unit test: pass
   * - E4
     - A walker replay now looks the line up, so the release of a failed
       install must be complete before the waiters replay.
     - medium
     - The waiters of a failed install replay only after its release is
       done. Assertion ``a_release_first``.
     - ``walk_failed_read`` (full size and 128 KB), ``walk_failed_read_fast``
       (128 KB): fail on the earlier RTL, pass
   * - E5
     - The error row of an uncached write did not say that its waiters are
       answered MEM_ERR, nor that the error is counted and its address
       captured.
     - medium
     - Section 9 row rewritten.
     - ``walk_failed_uncached_write`` (full size and 128 KB): fails on the
       earlier RTL, passes
   * - E6
     - A miss failed by its victim's write-back error answers its waiters
       MEM_ERR, and the walker exception was not stated for it.
     - low
     - Stated once below the error table of section 9.
     - ``walk_err_victim_wb`` (128 KB): fails on the earlier RTL, passes
   * - E7
     - A walker replay after an error that finds no free write-back entry.
     - medium
     - Holds as built. The replay waits with walker priority, and the
       requests behind it keep the error.
     - ``walk_err_wbb_wait`` (128 KB): fails on the earlier RTL, passes
   * - E8
     - Three copies of a line, the first write-back failing, and walker
       replays squashed by a new primary.
     - low
     - Holds as built.
     - ``walk_err_squash`` (128 KB): fails on the earlier RTL, passes
   * - E9
     - A key refresh with 43 dirty lines, one of whose write-backs fails
       while another domain's copy of the line waits.
     - high
     - Covered by the E1 fix.
     - ``refresh_failed_writeback`` (full size and 128 KB): fails on the
       earlier RTL, passes. ``refresh_failed_read_write`` (full size and
       128 KB): fails on the earlier RTL, passes
   * - E10
     - At the formal size two walker operations never share a chain, so the
       formal runs cannot reach the case, and no property states that a
       walked region is left empty when memory returns errors.
     - medium
     - The message model holds walker operations behind failed accesses and
       checks that each one leaves its copy invalid (``doc/models.rst``). No
       formal property was added.
     - ``make model`` (``dbl_msg.m``): pass, and a copy with the old rule
       fails
   * - E11
     - A request behind a walker operation decided after an error also
       waits for that operation's write-back.
     - low
     - Section 8.4 states the added wait. No cycle bound is stated for it.
     - ``walk_err_waiters`` prints the wait, unchecked against a bound
   * - E12
     - A port Clean-Invalidate answered MEM_ERR from a failed chain leaves
       its domain's copy valid, against the unconditional last paragraph of
       section 3.5.
     - low
     - Section 3.5 speaks of an OKAY response, and section 9 states that a
       request answered from a failed chain changes no cache state.
     - ``port_ci_err_chain`` (128 KB): pass
   * - E13
     - The wording of the new section 8.4 paragraph left out the failed
       walker operation, the counters and the miss-entry charge.
     - low
     - Reworded.
     - none, wording
