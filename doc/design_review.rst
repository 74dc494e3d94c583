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
     - top-level ``perf_int8`` (INT8_RW dimension 128, stride 192)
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
     - top-level ``grad_keys`` on ``mrb_train``
   * - The last gradient bags of version 5 complete, version 5 retires and
       the host reuses its memory while the optimizer still holds rows
       between lock and write.
     - high
     - A gradient bag keeps its version count until its row has been
       written and unlocked.
     - top-level ``grad_retire`` on ``mrb_train``
   * - A gradient job is running on table 5 (4,194,304 rows) when version 6
       with 1,048,576 rows is committed. A later segment names row
       3,000,000. Its entries are valid bag numbers and the shape check
       passes, so the optimizer writes far beyond the table.
     - high
     - Each segment's row is checked against the row count of the version
       it uses. Out of range, it is skipped or the job aborts by policy, and
       the row is never locked or written.
     - top-level ``grad_oor`` on ``mrb_train``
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
     - top-level ``grad_long`` on ``mrb_train``, and the 70,000-entry
       segment of ``tb_mrb_fetch``
   * - A bag lists row X 65,535 times and the host locks X for 800 cycles.
       Every request for X is parked, a small hold queue fills and the
       request path stalls for every queue.
     - high
     - When a request is parked, its bag issues no more rows until it
       re-enters. The hold queue holds one request per slot plus those
       between issue and the lock check.
     - ``tb_mrb_rowlock`` (parking, hold occupancy bound), ``tb_mrb_fetch``
       (no issue from a parked slot); row protocol model

Training variant
----------------

The plan of the training variant (the specification's section on it and the
contracts between units) was reviewed in the same way, by a reviewer who had
only the requirements and that plan. Its faults and their fixes follow.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The host locks row R, the first step of a patch of several rows. A
       gradient job has 127 segments on R, and their locks each take an
       entry behind the host's, so the table is full. The host's lock of row
       Q waits, so its APB write stalls, the release of R is never sent and
       the job never completes.
     - high
     - The lock table is partitioned. The host holds up to 32 entries and
       the optimizer 96, each counted from the placement of a lock until its
       entry is freed. A host lock command is accepted only while the host
       is below its share. Optimizer locks wait in an intake queue of their
       own and are placed only while the optimizer is below its share, so a
       placed lock always finds an entry and releases are never held behind
       a lock.
     - ``tb_mrb_rowlock`` (the failing sequence with the optimizer share full, host share full)
   * - Pipe 0 drains gradient bag G, then lookup bag V. V's vector run is
       accepted by the port and waits for its beats, which are behind G. The
       optimizer refuses G's header, because its oldest row waits for its own
       row write on port 0, held by V's run.
     - high
     - ``mrb_out`` takes the drains of a pipe strictly in order. A gradient
       accumulator's beats are taken only after the optimizer has accepted
       its header, and the optimizer accepts a header only with buffer space
       reserved. A vector's run is offered only when that vector is at the
       head of the drain order, so a run the port has accepted always has
       its beats flowing.
     - ``tb_mrb_out_train`` (gradient hand-off with random port stalls); top-level ``grad_race``
   * - Completion ring of two entries, one record unconsumed. A job is taken
       in cycle t, and the intake hold, which follows the consumer index a
       cycle late, is still low, so a third job is taken in cycle t+1 and its
       record overwrites the unconsumed one.
     - high
     - The scheduler applies the hold to its registered ``job_pending``
       again after the register, against the consumer index that includes
       the take.
     - ``tb_mrb_qsched`` (hold masks the registered pending); top-level
       ``cpl_full``
   * - The records of jobs N and N+1 of one queue are both in flight, and
       the B response of N+1 returns first. ``CPL_PRODUCER`` passes a record
       that is not yet in memory.
     - medium
     - A record is written only after the previous record of its queue has
       its B response, so ``CPL_PRODUCER`` advances in ring order. The
       specification says so.
     - ``tb_mrb_out_train`` (record order); the host model's ``CPL_PRODUCER`` check in every ``mrb_train`` test
   * - A job fails with ``ROW_READ`` at bag 3 and its record write gets
       SLVERR. ``ERR_STATUS`` could hold either error.
     - medium
     - The specification gives the job's own error precedence over the
       record write error.
     - top-level ``cpl_decerr``
   * - A gradient job with pool MEAN, or SUM with weights of 0.5. A design
       that passes the pool field to the pipe applies 1/n or ignores the
       weights.
     - medium
     - The pool field of a gradient job is ignored except that MAX is
       rejected, and every segment is a WSUM.
     - ``tb_mrb_fetch`` (gradient bags), top-level ``grad_reject``
   * - ``grads`` at an address ending in 0x04. A beat-based read takes the
       wrong bytes, and the entry width and range check are unstated.
     - medium
     - ``grads`` must be 64-byte aligned, entries use their low 32 bits and
       are not range checked. All three are in the specification.
     - ``tb_mrb_fetch`` (gradient bags)
   * - Abort at segment 3 with segments 4 and 5 already dispatched. Whether
       rows 4 and 5 are written, and what ``bags_done`` counts, is not
       stated.
     - medium
     - Each such segment is updated whole or left untouched, a segment in
       error is never written, and ``bags_done`` counts the segments
       dispatched.
     - top-level ``grad_oor``
   * - 64 current versions, 128 slots and 128 optimizer rows each hold a
       distinct superseded version, and a commit arrives. A skipped
       gradient bag that frees its slot before its count is released would
       be a 321st holder.
     - medium
     - ``MrbTrainCfg`` has 324 count entries: 64 current versions, 128
       slots, 128 optimizer tickets and 4 skipped gradient bags waiting in
       the optimizer's completion queue. ``mrb_tblver`` asserts that a
       commit never finds the pool empty.
     - ``tb_mrb_tblver``
   * - ``Cfg.optim_beats`` has no value. A dimension 512 FP32 row needs 32
       gradient beats and 33 row and state beats, so a smaller buffer
       refuses the row forever.
     - medium
     - ``Cfg.optim_beats`` is 1,024. Half holds gradients and a quarter per
       port holds rows and state, so the largest row (dimension 512, FP32)
       always fits, and about 56 rows of dimension 128 FP32 are in progress
       at once.
     - ``tb_mrb_optim`` (dimension 512)
   * - The host releases R and its entry waits for the held reads to
       re-enter. A lookup that matches that entry acknowledges a relock of R
       at once, and the host writes the row while a re-entered read takes it.
     - low
     - A host relock matches live entries only, never one that is draining
       its held reads.
     - ``tb_mrb_rowlock`` (ghost relock)
   * - A held read re-enters and, if the draining entry's count drops when
       the read leaves the hold queue, the next lock in the chain can park
       it again.
     - low
     - The count drops when the re-entered read passes the check.
     - ``tb_mrb_rowlock`` (no second park)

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
8. In ``mrb_train``, gradient-array reads are row reads of a bag that holds
   its slot, and the optimizer's row and state reads land in buffers that it
   reserves before it issues them. Writes never wait for a read, because a
   burst's W beats are offered only once the whole burst is held, and B
   responses are always accepted.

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
