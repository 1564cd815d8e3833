===============================
Dibbler-LLC Slice Design Review
===============================

1. Findings
===========

The slice plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan added cases S1 to
S5. Case P1 was found by the tag-pipeline model (``doc/models.rst``). Each row gives the failing case, its severity, the fix in the design or the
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
     - Conflict eviction is not built. Every conflict is served uncached, so
       no pending line can be taken.
     - ``conflict_uncached`` (formal size)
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
     - Walker and refresh are not built. No request is accepted before the
       clear ends and a key set is active.
     - ``reset_first_cycle``, ``reset_mid_traffic``
   * - R6
     - A partition takes a credit that has no tracker after a minimum is
       raised.
     - medium
     - Credits plus trackers never exceed the tracker count, and minimums sum
       to at most the tracker count less one (S2).
     - ``partition_min_limit``, admission and register unit tests
   * - R7
     - A one-region partition redraws a locked entry for ever.
     - medium
     - After four locked draws the request is served uncached.
     - ``locked_redraw`` (formal size), tag unit test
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
     - ``miss_stream``: 0.38 lines per cycle, listed as a known issue
   * - R11
     - Relocation or a full write-back buffer holds the shared pipeline and
       delays every partition.
     - high
     - No change. Relocation is not built. The effect of a full write-back
       buffer is listed as a known issue (S4).
     - not built (partition isolation run)
   * - R12
     - All-dirty misses are limited to about 0.25 lines per cycle.
     - medium
     - The limit is stated.
     - ``dirty_miss_stream``: 0.17 lines per cycle, listed as a known issue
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
     - Open. Listed as a known issue.
     - planned: ``isolation_with_writes``
   * - S5
     - A tenant that keeps one hot line busy stops the region walker from
       ever starting.
     - medium
     - The walker is not built. The interface specification (section 8.4)
       pauses admission of the partition until the trackers that hold the
       region's entries drain.
     - planned: ``walker_hot_line``
   * - P1
     - A decision that stalls through a maintenance cycle keeps tag data older
       than that cycle's writes, while the pending entry covering them
       retires, so it can claim a location an older install has just written.
     - high
     - A decision never fires on tag data read before a maintenance cycle it
       stalled through, and re-reads its sets first.
     - tag unit test (stall across a maintenance cycle), ``dbl_pipe.m``
