Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each fault below was shown with a concrete case.
The fix is part of the design, and the last column names the test or run
that covers it. Where none exists yet, that is stated.

Faults and fixes
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - INT8_RW, dimension 128, stride 192 is one three-beat burst with the
       scale in beat 2. The dequantizer needs the scale first, and waiting
       for it holds RREADY with the scale behind on the same channel, so the
       port deadlocks.
     - high
     - The beat holding scale and bias is read first as a one-beat burst of
       its own under the row's ID. A cache hit reads that beat first too.
     - ``tb_mrb_axim`` (scale beat order); top-level ``quant``
   * - Four live versions of one table, the oldest held by a bag of 65,535
       rows. A fifth commit waits for it, then for a cache sweep that yields
       to lookups, so the commit can wait far past 64 cycles.
     - high
     - One pool of 192 count entries (64 current plus one per slot), so a
       commit never waits. Lines carry a 32-bit version, and lines below the
       retire watermark are invalid at lookup, so no sweep exists.
     - ``tb_mrb_tblver`` (commit every cycle, 128 superseded versions held);
       top-level ``commit_running``
   * - Abort policy, bag 5 has a bad third index. Dispatch stops, row 2 is
       never summed, the bag keeps its slot and the queue's output stalls.
       The first bad bag reported depends on timing.
     - high
     - Abort and index or weight read errors poison the affected bags, whose
       remaining rows count as done. The record reports the lowest bad bag.
     - ``tb_mrb_fetch`` (abort and poison runs); top-level ``oor_abort``
   * - A gradient job on a BF16 table, then a commit to INT8 or to dimension
       256. Later segments update INT8 rows, or outputs overflow their array.
     - medium
     - A job records its dimension (and, for a gradient job, that its format
       is trainable) from its first bag. A later bag with a different
       snapshot stops the job with ``SHAPE_CHANGE``.
     - ``tb_mrb_fetch`` (shape change); no top-level test yet
   * - 256 reads outstanding, ``rst_n`` pulses, the memory still owes the
       beats. The first read after reset gets ID 0 and receives stale data.
     - medium
     - ``rst_n`` is also ARESETn of both ports and the stream, and the
       memory is reset with the block.
     - top-level ``reset_mid`` and ``reset_first``
   * - BF16 dimension 128 at 90% needs 0.9 line lookups per cycle plus 0.16
       tag writes for allocations on one single-port tag RAM, which caps
       lookups at 84%.
     - high
     - Tags banked by set, one lookup pipe per pipe, tag writes through a
       buffer into idle banks.
     - top-level ``perf_arrival_bf16`` (utilization figure)
   * - INT8_RW dimension 128, stride 192 is three beats and two lines. Both
       ports need 1.33 lookups per cycle against one.
     - medium
     - Covered by the previous fix. Each pipe looks up one line per cycle,
       and a row never has more lines than beats.
     - no test yet (INT8 throughput)
   * - Uniform traffic frees an MSHR every 6.4 cycles and takes it within 2.
       A hot row finds no free MSHR most of the time and is fetched again by
       every bag.
     - medium
     - A row allocates on its second touch through a small filter of recent
       misses, so streaming rows bypass the cache.
     - ``tb_mrb_cache`` (hot rows allocate, streaming rows bypass)
   * - Forward row 91 of table 5 and gradient vector 91 of a gradient job on
       table 5 share the key (5, v5, 91). One becomes the other's follower,
       and a later step hits the previous step's gradient.
     - high
     - Gradient-array reads are a request class of their own that skips the
       lock check, dedup and cache.
     - no test yet (training variant not built)
   * - The last gradient bags of version 5 complete, version 5 retires and
       the host reuses its memory while the optimizer still holds rows
       between lock and write.
     - high
     - A gradient bag keeps its version count until its row has been
       written and unlocked.
     - no test yet (training variant not built)
   * - A gradient job is running on table 5 (4,194,304 rows) when version 6
       with 1,048,576 rows is committed. A later segment names row
       3,000,000. Its entries are valid bag numbers and the shape check
       passes, so the optimizer writes far beyond the table.
     - high
     - Each segment's row is checked against the row count of the version
       it uses. Out of range, it is skipped or the job aborts by policy, and
       the row is never locked or written.
     - no test yet (training variant not built); rule in the specification
   * - One set with ways 0 to 6 filling and way 7 holding row A. A hit on A
       waits behind replays for over 1,000 cycles. Row B then allocates way
       7, its fill overwrites the line, and A's read returns B's data.
     - high
     - Each line counts reads pending from the hit until the last beat is
       read, and a line with pending reads is never a victim. With no way
       available the row is fetched without allocation.
     - ``tb_mrb_cache_race`` (held hits against allocations); cache pipeline
       model
   * - Row 7 is used by 100,000 bags of a batch. A segment is a bag and holds
       at most 65,535 entries, so the row is listed twice and updated twice,
       and Adagrad then takes 1.71 lr instead of lr.
     - medium
     - Gradient segments are exempt from the 65,535 limit, with 36-bit entry
       counts, so every row is one segment and gets one update.
     - no test yet (training variant not built); rule in the specification
   * - A bag lists row X 65,535 times and the host locks X for 800 cycles.
       Every request for X is parked, a small hold queue fills and the
       request path stalls for every queue.
     - high
     - When a request is parked, its bag issues no more rows until it
       re-enters. The hold queue holds one request per slot plus those
       between issue and the lock check.
     - ``tb_mrb_rowlock`` (parking, hold occupancy bound), ``tb_mrb_fetch``
       (no issue from a parked slot); row protocol model

Drain guarantee
---------------

Read data must always be accepted, because a stalled R channel blocks every
ID of its port. A row request therefore leaves ``mrb_fetch`` only when the
place its data will go is already reserved.

1. A bag holds an accumulator slot from dispatch until its vector has left
   ``mrb_out``. No row of a bag issues before the bag holds its slot.
2. In arrival order every returned beat goes to its bag's accumulator. The
   accumulate stage takes one beat per cycle per pipe, less a read-after-write
   stall bounded by the adder depth, which the input FIFO absorbs. The FIFO's
   free space drives RREADY.
3. In deterministic order a row issues without window space only as its
   bag's head, and the head drains straight to the accumulator. Every other
   row reserves window space before it issues, so the port never waits on the
   window.
4. Quantized rows bring their scale beat first under the same ID, so no beat
   waits for a later beat of its own row.
5. Descriptor, offset, index and weight reads land in buffer space reserved
   before they issue.
6. Followers of a dedup entry or an MSHR wait only for a fill already in
   flight, and a fill never waits for a follower. Requests held by a row lock
   wait only for the release, and a release never waits on the gather request
   path. A bag with a parked request issues nothing more, so the hold queue
   never fills.
7. Slots are freed in per-queue dispatch order, and the oldest bag of every
   queue holds its slot, so output drains and slots return.

Every beat that a port returns therefore has a place reserved for it that
drains without waiting for another read, and every wait ends on an event
that does not depend on the waiter.

Budgets checked
---------------

The budgets were recomputed with Little's law: about 91 rows in flight are
needed per port against 256 read IDs, about 7 bags in arrival order against
64 slots per pipe, and about 26 bags with a row in flight per pipe in
deterministic order, which gives 450 to 500 beats in flight per port against
about 320 needed. Index and offset reads cost under 4% of the port, the
accumulator banks see about 0.91 accesses per cycle at BF16, and the
dequantizing product is exact.
