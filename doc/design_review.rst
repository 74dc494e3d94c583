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
     - ``tb_mrb_fetch`` (shape change); top-level ``shape_empty``,
       ``grad_shape_empty``, ``grad_quant_empty`` and ``grad_reject``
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
       re-enters. Each pipe keeps its held reads in a pool sized for four
       reads per slot plus the two check stages.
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

Later changes
-------------

Three later changes were reviewed in the same way, from the requirements and
the plan documents alone: the pipelined lock engine of ``mrb_rowlock``, the
read-ahead of a queue's next job in ``mrb_fetch`` (descriptor and first
offsets), and the deficit refill of ``mrb_qsched`` (32 rows per unit of
weight). Each finding was then checked against the RTL. Where the RTL already
did the right thing, the rule was written into the specification or the
microarchitecture. Cases that still fail are known failures.

Row lock engine
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A host lock of row 91 is released with no reads parked, and its ghost
       is freed in the cycle in which an optimizer lock of row 91 is in the
       compare stage. If the third stage names the freed entry as its
       predecessor, the lock never starts blocking and ``opt_ack`` never
       comes. A read that parks on the entry in its last cycle is stranded in
       the same way.
     - high
     - None needed in the RTL. The third stage takes the tail that the
       compare saw as predecessor only while it is still valid and not freed
       in its own cycle (``decide_pred`` tests ``entry_valid_q`` and
       ``free_mask``), so the lock heads its chain and starts blocking. A
       read parks only on a blocking entry, and the entry is masked by
       ``unblock_mask`` in the cycle of its release acknowledge and is never
       blocking as a ghost. The microarchitecture now states both rules.
     - ``tb_mrb_rowlock`` (optimizer lock offered at 40 delays after a host
       release of the same row, with and without reads, and a cover count
       of locks whose compared predecessor was freed before insertion)
   * - An optimizer lock of row 91 starts blocking in cycle t, at the head
       of its chain or promoted by a free. A read of row 91 compared in
       cycle t passes. If it takes the epoch of cycle t+1, the lock is
       acknowledged while the read is in flight.
     - high
     - None needed in the RTL. A passing read is counted and stamped with
       ``epoch_q`` of its own compare cycle (``b_pass`` in
       ``mrb_rowlock_check``), and the flip takes effect at the end of
       cycle t, so the read is in the older epoch that the acknowledge waits
       for. The microarchitecture now states this for both cases.
     - ``tb_mrb_rowlock`` (continuous reads of one row under repeated
       optimizer locks, with cover counts of reads passed in the cycle a
       lock starts blocking, at insert and at promotion, and every
       acknowledge checked against the delivery of those reads); the
       top-level row patch test on BF16 rows of dimension 512 was not run
   * - Locks of rows 91 and 92 start blocking in consecutive cycles. If each
       flips the epoch, the second flip makes current again the epoch of the
       reads from before the first lock, so lock 92 is acknowledged early
       and lock 91 may never be.
     - medium
     - None needed in the RTL. ``flip`` is raised only with no drain in
       progress or when ``drain_done`` ends one, and entries that start
       blocking during a drain join ``group_next_q`` and are acknowledged
       after the next drain. The microarchitecture now states the rule.
     - ``tb_mrb_rowlock`` (30 rounds of two optimizer locks of two rows in
       consecutive cycles under continuous reads of both, each acknowledged
       within 400 cycles, with a cover count of consecutive starts)
   * - Software holds 32 locks, row 91 among them, and writes a lock of row
       91 again. ``lock_cmd_ready`` is low at the host share, so the
       ``LOCK_CMD`` write waits for a release that software cannot write,
       and the register port hangs.
     - high
     - Fixed. At the host share the waiting command is compared once
       through the engine without being placed (``HostProbe``). A relock of
       a row the host holds is then taken and acknowledged with no place in
       the order queue and no share entry. A lock of any other row is taken
       with ``lock_cmd_full``, so the register file completes the write with
       PSLVERR and sets ``LOCK_STATUS.LOCK_FULL``, and the lock takes no
       entry and no place in order. Below the share a relock is still placed
       and its share entry returned by ``skip_void``. A host lock counts
       until its release acknowledge, so a lock written after a
       ``RELEASE_ACK`` read is never refused for the lock just released.
     - ``tb_mrb_rowlock`` (a lock of row 91, 40 relocks, 31 new locks, then
       a relock at 32 host locks that must be acknowledged at once, and
       locks of new rows at the share that must be refused while optimizer
       locks go on), in ``tb_mrb_rowlock_share``. Top-level ``lock_full``
       (a 33rd lock refused within 16 cycles with ``LOCK_FULL``, a relock
       and a release taken at the share, and a lock taken right after a
       release acknowledge), passing on both variants
   * - Software locks row 91, then writes a lock of row 92 and reads
       ``LOCK_STATUS`` at once. If ``LOCK_ACK`` still shows the first
       acknowledge, software writes row 92 during the optimizer's update. A
       release written before its lock is acknowledged has no stated
       outcome.
     - medium
     - The register file already clears both acknowledge bits and sets
       ``BUSY`` when it takes a ``LOCK_CMD``, and a ``LOCK_CMD`` written
       while ``BUSY`` is set waits, with its APB transfer, until the last
       command is acknowledged, so a release never precedes its grant. The
       interface now states this in place of the PSLVERR the review
       proposed. One hole remains in the RTL: ``lock_cmd_ready`` can rise
       in the cycle of ``lock_ack``, and the register file, which gives the
       acknowledge priority over the clear, could take a waiting command in
       that cycle and keep the stale ``LOCK_ACK``. ``lock_cmd_ready`` is
       now held low in the cycle of ``lock_ack`` and ``release_ack``. An
       assertion of this inside ``mrb_rowlock`` would restate the ready term,
       so the check is the unit bench case, and no assertion in
       ``mrb_regs`` checks that a taken ``LOCK_CMD`` leaves no acknowledge
       bit set.
     - ``tb_mrb_rowlock`` (20 rounds in which the next lock or release
       waits on the port through each host acknowledge, and a command taken
       in an acknowledge cycle fails, as it does on a copy of the RTL
       without the hold). ``patch_running``, ``patch_evict``,
       ``grad_patch`` and ``optim_model_dump`` pass on ``mrb_train`` with
       the change. The top-level row patch test that
       reads ``LOCK_STATUS`` after every command and writes a second
       command while ``BUSY`` is set does not exist yet.
   * - The host holds row X, and 64 bags of one pipe each have 1 + d reads
       of X in flight when the first one parks. The hold queue of 160
       entries, shared by both pipes, fills, the check stops taking
       requests on both pipes, and every bag waits until X is released. A
       per-slot park flag in ``mrb_fetch`` also lets a slot with two parked
       reads resume when the first one re-enters.
     - high
     - Fixed in the lock engine. ``mrb_rowlock_check`` counts held reads
       per slot and pulses ``park`` for the first and ``unpark`` for the
       last, so the one flag per slot in ``mrb_fetch`` stays set until every
       held read of the slot has re-entered. With d = 11 (the eight output
       credits of ``mrb_fetch``, its issue register, stage A and the pick of
       the pulse cycle, as the ``lock_slots_shared`` entry below found) a
       slot holds at most twelve reads. Each pipe keeps its held reads in
       its own ``mrb_rowlock_hold`` of 770 entries (64 slots at twelve plus
       the two check stages), and a read is taken only while its pipe has an
       entry left for it, so one pipe's pool never stops the other pipe. An
       elaboration check enforces the size and ``mrb_rowlock_slot_bound``
       the twelve-read bound. Held reads wait
       on a list of their lock, a release moves the list to the back of the
       pipe's released list, and released reads re-enter in that order. A
       row locked again at once therefore delays a held read of another row
       by at most 769 re-entries, the bound the interface states. Free
       entries come from a counter and a FIFO, so no pick searches the
       pool.
     - ``tb_mrb_rowlock`` (64 slots of pipe 0 each send 12 reads of a
       locked row, then a read of another row on each pipe must pass within
       200 cycles), in ``tb_mrb_rowlock_share``. ``tb_mrb_rowlock`` fails a
       read still held 400 cycles (scaled by the output's ready rate) after
       its row was released, plus three cycles for each read still waiting
       at the release, which covers the re-entry bound in cycles but does
       not count re-entries. Mutant m48 (a release whose reads are appended
       behind a stale tail and never re-enter) is run against it. The
       random traffic of the bench sends at most eight more reads of a
       parked slot after its ``park`` pulse, besides the one waiting on the
       port, as ``mrb_fetch`` does. The ``tb_mrb_fetch`` case with two
       parked rows of one bag does not exist yet.
   * - The optimizer bound of about 0.1 rows per cycle leaves out the
       acknowledge wait. At the top level an entry waits for the drain in
       progress and then for its own drain, and gradient-array reads count
       in the epochs, so with a 400-cycle memory the 96 entries allow about
       0.06 rows per cycle.
     - low
     - The microarchitecture now gives the top-level estimate with the
       acknowledge wait. Leaving ``direct`` requests out of the epoch counts
       needs the delivery side to know them and is not done.
     - Not covered. The top-level optimizer rate on ``mrb_train`` with and
       without a lookup load was not run.

Read-ahead of the next job
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Job 10 of queue 3 stops with ``OFFSET_READ`` while its read of the
       next offsets line is held back by the memory. If the first offsets of
       job 12 were read ahead into the same bank, job 12 could take the late
       line for its first bag.
     - low
     - The read-ahead of the next job's first offsets was taken out before
       it landed, because ``tb_mrb_fetch`` failed on the 70,000-entry
       gradient segment with it, so offsets are read only for the running
       job. A later attempt must keep a stopped job running until its last
       offsets read has returned and must give an error on a read-ahead line
       to the job it was read for.
     - ``tb_mrb_fetch`` (jobs stopped on offsets errors)
   * - Gradient job 21 is read ahead behind gradient job 20 on queue 7. If
       its first segment were offered before ``rows[0]`` arrived, the grant
       would check and lock the row word that job 20 left in the buffer.
     - low
     - None needed. A segment is formed only once its ``rows`` word has
       arrived, and the ``rows`` stream is emptied when a job starts and is
       not read ahead.
     - ``tb_mrb_fetch`` (gradient jobs back to back on one queue)
   * - Software clears ``CONFIG.enable`` of queue 3 while the descriptor at
       ring index 10 is being read, moves ``RING_BASE`` and enables the queue
       again. The old entry 10 arrives, is taken and runs, and the new entry
       10 is never read.
     - medium
     - The interface now states what clearing enable does and that the ring
       registers may be changed only while the queue is disabled and
       ``CONSUMER`` equals ``DOORBELL``. There is no queue idle status bit,
       so a disabled queue with pending entries cannot have its ring moved.
     - Not covered. A top-level test that disables a queue in mid-traffic
       does not exist yet.
   * - A descriptor with op 0 and a stale ``offsets`` field arrives. If its
       first offsets were read ahead before the check rejected the job, the
       port would read an address that no valid job names.
     - low
     - Not applicable while the first offsets are not read ahead. The
       descriptor alone is read for a rejected job.
     - ``tb_mrb_fetch`` (rejected descriptors)

Deficit refill
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Queues 0 and 1 on level 3, weight 1. Queue 0 is paused with credit
       and a formed bag, or sits at its cap with credit, and queue 1 has used
       its credit. If queue 0 kept the level from refilling, queue 1 and
       every lower level would wait for the resume or for 64 cycles in every
       round. The interface did not say that a paused or capped queue is
       left out of the refill decision.
     - low
     - None in the RTL, which already does this. Only enabled and unpaused
       queues are level members (``level_member`` from ``active``), and
       ``blocking`` also needs ``inflight_q < cap``, so the refill condition
       ``(blocking & top_members) == '0`` ignores both queues. A paused
       queue is not refilled and keeps its credit. Both documents now give
       the same rule, and the interface lists the queues that never delay a
       refill.
     - ``tb_mrb_qsched`` (paused queue in credit with a formed bag: no
       decision without a grant beyond the refill cycle, credit unchanged;
       queue at cap 1 in credit: 31 refills past it in 2,000 cycles)
   * - Queue 0 (weight 255) holds credit, has a job pending and offers a
       bag every 500 cycles. Queue 1 (weight 1, level 3) has one-row bags
       and queue 2 is on level 2. After each quantum of queue 1 the level
       waits 64 cycles, and queue 2 is not served either, against the
       interface claim that the scheduler never idles while a queue is
       eligible.
     - medium
     - At the time of this review the RTL was not changed (it is fixed
       since, see Level wait and queue idle bit). The interface now states
       the intended outcome: a waiting level cannot be served and the levels
       under it are, and the wait and its cost for the level's own queues
       are stated in place of the claim. The wait itself stays, because it
       keeps the weighted shares of queues with gaps between offers. With
       the limit set to 1 cycle the unit case with offer gaps falls from
       1:2:4:8 to nearly equal shares. The fix needs a wait count per level and
       a level choice that skips a waiting level, and it changes
       ``mrb_qsched_strict_priority``, the formal ``strict_priority``
       property and the level check of the unit testbench with it.
     - ``tb_mrb_qsched_wait`` (failed before the fix with about 3,000
       decisions without a grant in 6,000 cycles on seed 1)
   * - A gradient segment of 1,000,000 entries beside lookup bags of 32
       rows at equal weight takes 1,000,000 rows for every 131,072 of the
       other queue, and the first segment exceeds the interface bound.
     - low
     - None in the RTL. ``mrb_fetch`` saturates the offered row count at
       131,071 (``OfferRowsMax``), and ``mrb_qsched`` charges it in full.
       Widening the charge to 36 bits would change ``bag_offer_t`` and the
       credit width for a case that only very hot rows reach. The interface
       now states the saturation and gives the bound in charged rows, with
       the excess share of such a gradient queue.
     - ``tb_mrb_qsched`` (bags of 131,071 rows beside 32-row bags, 150,000
       cycles, both queues within the bound). The saturation of 131,072 and
       1,000,000 entries is in ``mrb_fetch`` and has no unit case yet.
   * - Queue 0 (Q = 32) at 64 rows is granted 100 rows and the grant is
       withdrawn around a refill, leaving 96 rows. A queue whose work runs
       out with 60 rows keeps them through a refill that only limits what it
       adds.
     - low
     - None in the RTL. A refill writes ``min(restored + Q, limit)``, where
       ``restored`` already holds the charge of a grant withdrawn in the same
       cycle and the limit is 2Q with work left and Q without, so a credit
       above the limit is lowered. No other refill can fall between a grant
       and its withdrawal, because a held grant stops every decision
       (``load``). Both documents now state this, and the interface says that
       a queue returning before the next refill can take up to 2Q.
     - ``tb_mrb_qsched`` (credit after every refill checked against 2Q or Q
       at the weight of the refill edge, in every phase, with 1,208 refills
       meeting a withdrawal on seed 1; queue left without work at 64 rows and
       lowered to 32)

Level wait and queue idle bit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The level-wait fix in ``mrb_qsched`` and the ``STATUS.idle`` bit came after
the review above. The cases below were worked through with the change and
have not had a separate review.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The level-wait case of the deficit refill table. Queue 0 (weight
       255, level 3) holds credit and offers a bag every 500 cycles, queue 1
       (weight 1, level 3) is out of credit, and level 2 gets nothing while
       level 3 waits.
     - medium
     - Each level has its own wait count. A level whose eligible queues are
       out of credit while one of its queues blocks is stalled and not ready,
       and the highest ready level is served. ``mrb_qsched_strict_priority``
       now allows a higher-level eligible queue to be passed over only when
       it is out of credit and its level is stalled with the wait not run
       out. The formal ``strict_priority`` property was split into
       ``strict_priority`` and ``refill_first``.
     - ``tb_mrb_qsched_wait`` (seed 1: 2,878 level-2 bags and 1,467 bags of
       queue 1 in 6,000 cycles), ``tb_mrb_qsched`` (every decision against
       a model of the level choice), formal ``strict_priority`` and
       ``refill_first``
   * - Level 3 waits for queue 0 while a level-2 grant is held by
       ``grant_ready`` low. A wait counted in decisions stops during the
       hold, and the level waits longer than 64 cycles.
     - low
     - The wait counts cycles. At 64 the level is ready and is refilled at
       the next decision.
     - ``tb_mrb_qsched`` (the model counts cycles, with ``grant_ready`` at
       10% to 100% in the random phases)
   * - Queue 3 is disabled in the cycle after ``mrb_fetch`` took its
       descriptor request into the port register. ``job_pending`` falls
       before the request shows at the port, so an idle bit built from the
       pending job and the open reads alone reads 1 for one cycle, and
       software could move the ring under a read that is about to issue.
     - high
     - ``queue_busy`` also holds ``pending_last_q``, the pending job of the
       cycle before. ``mrb_qsched_desc_pending`` checks at the top level that
       a request never shows later than that.
     - formal ``idle_no_read`` (fails with ``pending_last_q`` left out),
       ``tb_mrb_qsched`` (``queue_busy`` against the model in every cycle),
       ``tb_mrb_regs`` (the idle rule against the model)
   * - A queue is disabled in the middle of a job. Its running and taken
       jobs resume only when it is enabled again, so it never reads idle.
     - low
     - None. The interface states that such a queue must be enabled again
       before its ring can be moved.
     - ``tb_mrb_regs`` (a disabled queue with ``CONSUMER`` ahead of
       ``CPL_COUNT`` reads 0 until its jobs complete)
   * - Every accumulator slot is in use and held long. Level 3 waits for a
       late queue in credit, while the lower levels, served during the
       wait, take each freed slot. The wait count restarted whenever no
       queue of level 3 was eligible, which without a free slot was almost
       every cycle, so the out-of-credit queue of level 3 got nothing until
       the late queue's credit ran out.
     - medium
     - The wait is decided on the queues that wait for a slot, without the
       free-slot test, so the count runs while the level waits, slot or no
       slot. The bench's model had restarted the count the same way and was
       corrected from the specification.
     - ``tb_mrb_qsched_wait`` (slots held about 400 cycles: the queue got
       0 bags before the fix and 2,507 of 6,030 after), ``sched_wait_full``
       on both variants (failed on ``mrb_infer`` with the RTL before the fix)
   * - A lower request arrives while the round-robin arbiter's grant waits
       for ``advance``. The pick moved to the new request, so a caller that
       had started acting on the old pick saw it change.
     - low
     - The arbiter holds its grant until ``advance`` while the request
       stays. ``mrb_rr_arb_grant_stable`` and the formal ``grant_stable``
       property check it.
     - formal ``mrb_rr_arb`` (fails on the arbiter before the fix), unit
       benches of every caller, both variants' top-level tests

Accumulator copies
~~~~~~~~~~~~~~~~~~

The copies of an arrival-order accumulator and their fold at drain change the
pool, so the cases below were worked through against the plan and then the
RTL. No review by readers of the requirements and the plan alone has been
held for this change.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Slot 5 of pipe 0 holds a BF16 bag of dimension 128 in arrival order
       with all four copies written. Its vector drains, ``mrb_out`` frees the
       slot after the last stream beat, and a new bag opens slot 5, clearing
       its written bits, while a fold of slot 5 could still be running. A fold
       that re-issued copy words into copy 0 through the read-modify-write
       pipe after the drain, or that read the written bits at each read,
       would add rows of the new bag into the old vector or drop copies.
     - high
     - The fold reads every copy of a word before the word leaves, from a
       copy of the written bits taken when the drain starts, and the fold
       pipe carries data only. The last vector beat leaves after the last
       read of the slot, so the open that follows ``slot_free`` comes after
       every read of the old bag. ``mrb_pool_acc_open_idle`` checks that no
       open meets a drain of its slot.
     - ``tb_mrb_pool`` (1,500 random bags reopening 64 slots, arrival bags
       of up to 40 rows, and 64 eight-row BF16 vectors of dimension 128
       drained back to back)
   * - The last beat of the last row of a lone bag is accepted in cycle t
       and reaches write-back in cycle t + 12 at the earliest (one cycle in
       the input skid), where ``row_done`` is pulsed.
       A drain that started before that write would copy the written bits
       without it and read a stale word.
     - high
     - None needed. Rows are counted when their last beat is written, the
       beats of a row enter in order and the pipe keeps their order, so every
       beat of the bag has been written when ``done`` is pulsed three cycles
       later. Retired runs cannot finish the count earlier, because every
       data row still counts at its own write. The reader starts two cycles
       after ``drain`` at the earliest. ``mrb_pool_acc_drain_settled`` checks
       that no beat of the draining slot issues or writes during its drain.
     - ``tb_mrb_pool`` (lone bags of dimensions 8 to 512 drained as soon as
       they are done, and the assertion in every case)
   * - ``mrb_out`` holds ``acc_ready`` low while the reader has eight words
       of one vector in the fold. The old credit counted only the read in
       its first stage, so up to twelve more words could arrive at a full
       FIFO and be lost.
     - high
     - The reader counts the words in the fold and issues a word only while
       they and the FIFO's contents leave room in the 16-entry FIFO.
       ``mrb_pool_in_fifo_push_room`` of the drain FIFO and
       ``mrb_pool_acc_fold_credit`` check it.
     - ``tb_mrb_pool`` (``acc_ready`` at 70% in random traffic)
   * - A deterministic bag drains through the fold with one copy, and each
       word passes its adders with -0.0 as the other operand. If that changed
       a word (a -0.0 sum, or a NaN), the result would differ from the model.
     - medium
     - None needed. Every stored word is an adder output, and the adder
       returns such a word unchanged when -0.0 is added (-0.0 stays -0.0,
       and a NaN is already canonical). MAX words pass the same way in the
       accumulate stage.
     - ``tb_mrb_pool`` (deterministic bags bit for bit in random traffic,
       lone deterministic bags of dimensions 8 to 512 under SUM and MAX)

Review of the lock engine and the copies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pipelined lock engine and the accumulator copies were then reviewed by a
reader who had no part in either and worked only from the requirements, the
interface specification and the microarchitecture. The cases worked with no
fault were: lock and release of one row by the host, the optimizer and the
host again back to back, a host relock at the host share, a release whose
invalidation overlaps the next pick, reset in mid-lock, MEAN over four copies
and a deterministic bag in a slot just left by an arrival-order bag. The
budgets of the hold queue, the lock shares, the index chunks and the copy
placement were recomputed and found sufficient. MEAN over four copies is run
at the top level by ``mean_copies``, and deterministic bags in slots just left
by arrival-order bags by ``slot_reuse``. The rows below are the faults
reported, each checked against the RTL afterwards where the last column says
so.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - MAX bag of one row with element 0 at -2.0, alone in copy 0. Read as
       written, the fold takes the larger of the word and -0.0 at each level
       and gives -0.0.
     - high as read, none in the RTL
     - None needed. ``mrb_pool_fold`` adds -0.0 to a lone word in every mode,
       which leaves it unchanged, and takes the larger of two words only for
       a pair under MAX. The microarchitecture's wording is to be made
       explicit.
     - ``tb_mrb_pool`` (lone deterministic bags under MAX, bit for bit),
       ``fold_lone``
   * - Deterministic SUM bag of one FP32 row whose element is the NaN
       0xFFC00000. The model makes no addition, while the fold's adders
       return the canonical NaN 0x7FC00000.
     - medium as read
     - The specification now says that a NaN taken from a lone row leaves as
       0x7FC00000 too, and the reference model makes every NaN of a result
       canonical. The fold adds -0.0 to a lone word, so the RTL already gives
       0x7FC00000.
     - ``special_values`` (lone rows holding 0xFFC00000, 0x7FC00001 and
       0x7F800001 under every mode and order)
   * - Arrival SUM bag with element 0 at +2^127, -2^127 and +2^127. Two rows
       in one copy overflow to +inf, although the exact sum is 2^127 and the
       error interval stays finite. One accumulator in the order +2^127,
       +2^127, -2^127 overflows the same way.
     - medium
     - The specification's infinity exception is now worded by the terms of
       each sign: +infinity is allowed where the positive terms, grown by the
       error factor, pass the largest binary32 value, -infinity likewise, and
       NaN where both do. The reference model checks exactly this. It is a
       deviation from the requirement's error bound, which no order of
       floating-point additions can meet at overflow.
     - ``special_values`` (+2^127, -2^127, +2^127 and two pairs of opposite
       signs, in both orders)
   * - An arrival bag's last row in copy 1 is still in the dequantizer when
       the pipe input takes its last beat. If ``done`` fired then, the drain
       would miss the row and its late writes would land in the next bag of
       the slot.
     - high as read, none in the RTL
     - None needed. ``done`` is pulsed only after the last beat of every row
       is written, as the row on the lone bag above states. The
       microarchitecture is to say so in the Pipes section.
     - ``tb_mrb_pool`` (``mrb_pool_acc_drain_settled``)
   * - MAX bag under the zero policy with indices -1 and 7, row 7 at -3.0.
       Read as written, a zero run only counts and writes no +0.0, so the
       result is -3.0 instead of +0.0.
     - high as read, none in the RTL
     - None needed. The fold applies a zero row once to every word of a bag
       that took one (the larger of the word and +0.0 under MAX, and -0.0
       made +0.0 otherwise). The microarchitecture is to say so.
     - ``max_zero``, ``fold_lone``
   * - Optimizer rate: the Row locks section estimates 0.06 rows per cycle
       from 96 entries held for about 1,500 cycles, while the Optimizer
       section gives a bound near 0.1.
     - medium
     - The two figures bound different things. The Optimizer section's
       figure holds an entry across a read and a write latency only, as in
       ``tb_mrb_optim``. The Row locks section adds the two drains that an
       entry waits for at the top level and gives about 0.06 rows per cycle
       with its derivation. Neither figure is measured at the top level.
     - ``optim_rate``, a known failure whose rates stay under their
       floors
   * - A bag's read of locked row L is held, and three further reads of the
       bag pass the check and reach the port. The interface says the bag
       issues no further rows.
     - low
     - The interface now says that a bag issues a bounded number of further
       rows after its first held read and then none until every held read
       of it has resumed. The bound is eleven (the eight output credits of
       ``mrb_fetch``, its issue register, stage A of the check and the pick
       of the pulse cycle), as the ``lock_slots_shared`` entry below found.
     - ``mrb_rowlock_slot_bound`` in ``tb_mrb_rowlock`` and every top-level
       test
   * - A read held on host lock L1, with an optimizer lock L2 of the row
       chained behind it. If the parked count fell when the read left the
       hold queue, L1's ghost would be freed and L2 would block before the
       read is checked again, so the read would be parked on L2.
     - high as read, none in the RTL
     - None needed. The count of an entry falls only when a re-entered read
       leaves stage B of the check (``leave_valid``), and the ghost is freed
       and its successor starts blocking in the two cycles after the last
       one leaves, so every read it held has passed by then. The lock
       pipeline model asserts that a re-entered read is never parked.
     - ``mrb_lock_pipe`` model, ``tb_mrb_rowlock`` (requests held by a host
       lock of R all pass before the optimizer lock chained behind it is
       granted)
   * - A ``LOCK_CMD`` write waits with PREADY low when ``rst_n`` is asserted
       and the APB master keeps the transfer open. The specification says
       nothing of an access that spans a reset.
     - low
     - The specification now makes ``rst_n`` the PRESETn of the APB port, so
       the APB master is reset with the block, and an access open at reset
       ends without a response.
     - none, a rule on the system

Pool and output timing
~~~~~~~~~~~~~~~~~~~~~~

The paths of the pool and the output unit that no synthesis had timed were
read gate level by gate level against the 2,500 ps period, which leaves about
25 to 30 levels of simple gates after register overheads. The unit
synthesis of ``mrb_out`` (``make synth UNIT=mrb_out``, mrb_infer parameters,
before the changes below) met timing with 160.0 ps of setup slack, from the
``acc`` input to the output multipliers, and 452.3 ps register to register.
``mrb_pool``, ``mrb_dequant`` and the training build of ``mrb_out`` were not
synthesized after these changes.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A beat leaves the ``mrb_dequant`` buffer macro and its skid select.
       Its slot selects the dimension, mode and copy count among 64 slots,
       the banks follow from a 10-bit add and compare, and the copy pick
       compares slot, group and banks against four front stages before
       ``in_ready`` reaches the dequantizer's pop. That is about 24 levels
       after the macro's clock to output, and in a unit run of ``mrb_pool``
       it is an input to output path with 500 ps.
     - medium
     - A two-entry skid in ``mrb_pool_acc`` takes the beat with its banks,
       weight and copy count worked out. ``in_ready`` is the skid's count,
       and the copy pick starts from its flops.
     - ``tb_mrb_pool`` (every mode and order, lone-bag intake still 1.000
       beats per cycle); top-level ``smoke``, ``random``, ``quant``,
       ``big_bag``, ``single_rows``
   * - The head update, retired run and ``done`` picks of ``mrb_pool`` and
       the MEAN pick of ``mrb_out`` encode the lowest request to an index
       and select the picked slot's head, run end, count or row count with
       it. The retired-run path (16-bit compare, 64-wide prefix OR, index
       encode, 64-way select, head write) is about 29 levels.
     - low
     - The state is read as an OR of the one-hot grant ANDed with each
       entry, which takes out the encode, about 19 levels for the retired
       run.
     - ``tb_mrb_pool``, ``tb_mrb_out``, ``tb_mrb_out_train``
   * - In the training variant the round robin over due records, the
       16-way select of the queue's ring size and base, the ring mask and
       the 48-bit address add, or the two 32-bit bad bag compares, lie in
       one cycle, about 30 levels.
     - medium
     - The record is built from the picked queue in the cycle after the
       pick. Its error bits are cleared in that cycle, which nothing else
       writes then, because the job's writes are all done.
     - ``tb_mrb_out_train``
   * - ``reset_apb`` at seed 1 on ``mrb_infer``, at the commit before the
       accumulator copies: after the third of three resets in mid-traffic,
       ``mrb_pool_head_row`` of the port 1 pool fires at about cycle 9,495
       while the four jobs posted after the reset run.
     - high (a row of another bag)
     - The cause is in ``mrb_pool_window``, and the resets play no part. A
       deterministic row whose first two beats had drained kept its entry,
       and its last buffer went back to the free list and was given to
       another row. When the row's late beats came back, the window wrote
       the link of that stale buffer, which cut the other row's list, so
       the other row drained this row's beat a second time. A beat link is written only while the row still holds an
       undrained beat after the cycle's drain. Otherwise the new beat only
       becomes the row's read pointer, as before. The assertions
       ``mrb_pool_window_link_held`` and ``mrb_pool_window_write_free``
       check that a link is written only from a buffer that holds an
       undrained beat and that a new beat never takes such a buffer. The
       first takes the fixed link condition as given, so it does not catch
       the old link write. That write is kept as mutant m49, which the
       split-row case of ``tb_mrb_pool`` kills, because it hands the split
       row's last buffer to a held row before the late beats arrive.
       A variant of the assertion on every write of an existing row failed
       ``tb_mrb_pool`` at cycle 141 on the old write, on a stale buffer that
       was free. The cause was found on a traced run of the old commit.
     - ``tb_mrb_pool`` (split-row case), ``reset_apb``,
       ``window_split_row`` (late beats of a row that crosses a 4 KiB
       boundary, into emptied rows under filler traffic)

Tag pin stage, row counts and configured sizes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three changes made to meet the clock were reviewed from the requirements, the
interface specification and the microarchitecture alone, by a reader who had
no part in them: the cache's tag RAM pins driven from registers (a tag read
two cycles after its grant, the write grant that waits for a cycle with no
read grant, the extra busy cycle of a drained way, and registered hit and miss
events), the pool's per-slot rows-left counts with ``done`` one cycle later,
and the per-queue state sized from ``Cfg.num_queues``. No failing case was
shown. The cases worked were a lookup in the cycle a fill writes its tag, an
invalidation meeting a fill of the same set, a fill that ends in the first
cycle of a row release, a release whose invalidation overlaps a lookup of the
same row, a merge in the extra busy cycle, a two-round release with a write
pending between the rounds, the release cost, the bank budget with tag writes
of two bank cycles, the last row of a bag and a retire of its slot in one
cycle, a slot reopened after ``done``, reset in the middle of each, and a
queue number at or above the configured count. The questions it left are
below, with the answer where the RTL was read for it.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Question
     - Answer
   * - How is ``done`` raised exactly once, and when for a bag of no rows?
     - A slot's finish is tested only in a cycle with a row end or a retire
       of the slot, and a bag opened with no rows is pending at once
       (``mrb_pool_rows``). Checked in the RTL.
   * - Can two retired runs reach the row counts of one pipe in one cycle?
     - No. The counts take one retire a cycle per pipe. Checked in the RTL.
   * - Does an invalidation read count as a read grant for the tag write
       grant, and how does its clear reach the valid bits in the cycle the
       tags return?
     - Open. ``tb_mrb_cache`` releases rows under traffic (649 releases at
       seed 1), but no case aims a fill at the set of a release.
   * - When is ``fill_done`` raised against the drain of the fill's tag
       write, and what does a follower replayed before the write do?
     - Open. ``tb_mrb_cache_race`` merges at fill end and passes.
   * - What does a lookup do with a way that is busy in its hit stage, and
       can two lookups of one key less than four cycles apart both allocate?
     - Open. The dedup window merges requests of one key in flight, and
       ``tb_mrb_cache`` checks hits and data, but no case aims at it.
   * - Is a reservation made by a row decision seen by the victim choice of a
       lookup one cycle younger?
     - Open.
   * - Was the Murphi cache pipeline model updated for the pin stage, the
       write grant rule and the busy cycle?
     - No. The model still has the earlier pipeline, and this is a known
       issue.

Slot reservation
~~~~~~~~~~~~~~~~

The slot kept for every queue with no bag in flight was planned after the
first case below was run at the top level. The plan was then given with the
requirements to a reviewer who had no part in it, and the other rows are the
faults reported. The gradient case and the reorder window case were found
by the top-level tests. The gradient case is fixed in ``mrb_out``, and the
reorder window case is open.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Table 0 FP32, dimension 16, 5,000 rows, queues 0 and 1 enabled with
       cap field 0, memory latency 1 to 6 cycles. The host locks row 17 of
       table 0, then queue 0 posts a job of 276 bags, bag b = {17,
       1000 + b}, and 3,000 cycles later queue 1 posts 10 bags of two rows
       in 100 to 4,099. Every bag of queue 0 parks on row 17 and keeps its
       slot, queue 0 holds all 128 slots, and queue 1 gets none until the
       release 8,000 cycles later. The same happens under an optimizer lock
       and with several queues meeting one hot row, so a smaller cap is no
       fix.
     - high
     - ``mrb_qsched`` keeps one slot for each queue with no bag in flight,
       enabled or not, and grants a queue with bags in flight only while
       more slots are free than queues with none. A register of free slots
       less such queues, kept by events, holds the grant path short. A
       queue running alone holds at most 113 bags. The level stall was
       changed with it, because a queue in credit refused by the rule
       stopped the wait count of its level and an idle queue of the level
       out of credit never saw a refill.
     - ``tb_mrb_qsched`` (queue 15 keeps every slot it takes: before the
       fix it held 128 and queue 14 got no bag in 5,000 cycles, after it
       holds 113 and queue 14 gets 228; with the old stall rule queue 14
       stopped after 16), formal ``slots_kept`` and ``margin_match``
       (planted faults q01 and q02), top-level ``lock_slots`` (both
       variants) and ``lock_slots_optim`` (``mrb_train``), which fail before
       the fix
   * - A queue has two bags in flight, and both free their slots in one
       cycle, one on each ``slot_free`` lane (or one is freed as its queue's
       held grant is withdrawn). A drain looked up per lane counts the queue
       twice, the margin falls one short for good, and after 112 such events
       every queue is held to one bag.
     - medium
     - A lane counts its queue's drain only when no earlier lane of the cycle
       named the same queue, and a withdrawal only when neither lane did.
     - formal ``margin_match`` (planted fault q02 fails it at step 8),
       ``mrb_qsched_margin_count`` in every unit and top-level run
   * - The plan changes what the ports show but not the specification. A
       model built from the cap field and the eligibility rule grants a lone
       queue its 114th bag, and a queue whose bags park meets the conditions
       of the row-share bound while getting no rows.
     - medium
     - The specification states the slot rule under Queue scheduling, at the
       cap field and in Limits, adds the slot rule to the conditions of the
       share bound, and says under Row patches that the later bags of a
       waiting bag's queue wait too.
     - ``tb_mrb_qsched`` (every decision against a model of the new rule)
   * - Level 3 has two queues with parked bags, one in credit, and no spare
       slot, while an idle queue of level 0 has its bag formed. Level 3
       stalls and its count reaches 64. Were the level then ready without an
       eligible queue, it would be refilled with no bag or win every
       decision, and the level 0 queue would lose decisions or never get its
       kept slot.
     - low
     - None in the RTL, where a level whose count has run out is ready only
       with an eligible queue. The microarchitecture now says so.
     - ``tb_mrb_qsched`` (queue 7 at level 1 gets its kept slot while level
       2 stalls beside queue 15)
   * - ``mrb_train``: the host locks row 17, and a gradient job of 200
       segments runs with segment 0 on row 17. Segment 0 holds ticket 0 and
       its ring space while its lock waits, segments 1 to 127 take the other
       tickets, and the header of segment 128 is refused. It heads its
       pipe's drain order in ``mrb_out``, so the lookup vectors of every
       other queue on that pipe wait until the release.
     - high
     - ``mrb_out`` selects a gradient bag only against optimizer credit: a
       ticket and the bag's own gradient ring and row ring beats, returned
       by ``mrb_optim`` as it frees them. A queue whose head waits for credit
       is skipped, so the other queues' vectors leave and the gradient bags
       wait in their slots. The credit is taken at the output select and not
       at the scheduler's grant, so it is not held across the gradient
       fetch and the optimizer keeps its concurrency. A header that reaches
       the optimizer always finds its space, which also keeps the
       ``grad_race`` case above closed.
     - top-level ``grad_lock_dim16`` and ``grad_lock_dim128`` on
       ``mrb_train`` (fail before the fix), ``tb_mrb_out_train`` (the
       optimizer model holds its space, vectors must pass the waiting
       gradient bags, and a header beyond the model's space fails),
       ``tb_mrb_optim`` (headers sent against the returned credit, every
       ticket and beat back at the end), formal ``mrb_out_credit``
       (planted faults c01 and c02), ``mrb_optim_credit_room`` in every
       run
   * - ``mrb_infer``: queues 0, 2 and 3 each post 100 bags that hold row 17
       (locked by the host) among up to three other rows, in random order
       modes, and queue 1 then posts two jobs of two-row bags. At some seeds
       queue 1's bag takes its kept slot but does not finish until the
       release. Reads of a hot bag picked up to ten cycles after its locked
       read reach the eight-entry output pool of ``mrb_fetch_issue`` after
       the park, and the pool moved no read of a parked slot. Once a pipe's
       pool holds only such reads, its output credits are gone and nothing
       more is picked on that pipe, queue 1's rows included. The hold pools
       assumed that at most three reads follow a park.
     - high
     - Fixed in ``mrb_fetch_issue`` and the hold sizing. The pool is now an
       eight-entry FIFO that sends every row on in pick order, parked slot
       or not, and the lock check holds those of locked rows on the list of
       their lock, as it holds the first. The pick of a slot stops once the
       ``park`` pulse lands, so at most eleven reads follow its first held
       read (the eight output credits, the issue register, stage A and the
       pick of the pulse cycle). Each pipe's hold pool has 770 entries (64
       slots at twelve reads plus the two check stages), which the
       elaboration check enforces, and ``mrb_rowlock_slot_bound`` checks the
       twelve-read bound. Its free entries are kept in a RAM FIFO, because
       a flop FIFO of 770 entries is past the flow's limit on inferred
       memories. Held reads still re-enter in release order and,
       for one lock, in park order, and the drain guarantee below holds as
       stated.
     - top-level ``lock_slots_shared`` (seeds 1 to 11 on ``mrb_infer``, 1 to
       6 on ``mrb_train``), ``tb_mrb_fetch`` (a slot parked while the output
       FIFO is full of its rows, and a bag of another queue on the same pipe
       finishes before the unpark, which fails on the RTL before the fix),
       ``tb_mrb_rowlock_share`` (64 slots of one pipe at twelve held reads,
       then a read of another row passes on each pipe)
   * - ``mrb_train``: the host locks row 23, and a gradient job of 160
       segments on queue 2 has segment 12 on row 23. Queue 3 then runs a
       gradient job of 60 other rows. Tickets and the gradient ring retire
       in order, so once they run out behind segment 12, the segments of
       queue 3 get no credit and its job waits until the release, although
       it needs no locked row.
     - high
     - Fixed in ``mrb_optim``. Tickets come from a free list and go back as
       each row finishes, and both rings are taken and freed in blocks of
       four beats through a block table per ticket, so a row behind a lock
       holds only its own ticket and blocks. The credit counts blocks, from
       the one ``opt_need_of``. The engine and the release pick go round
       robin, since ticket numbers carry no age, and a row with a read error
       passes through the engine to free its blocks.
     - top-level ``lock_mix_grad`` on ``mrb_train`` (seeds 1 to 3, failed
       before the fix), ``tb_mrb_optim`` (one row's lock acknowledge held
       while 384 other rows complete, twice, and every ticket and block free
       in the unit at the end of each phase), assertions
       ``mrb_optim_grad_blocks``, ``mrb_optim_row_blocks`` and the free list
       checks in every run, and ``mrb_optim_credit_full`` (bound into
       ``mrb_core`` in the ``mrb_train`` testbench: the credit is full
       whenever the optimizer is idle and no header or credit is in
       flight)
   * - Both variants: a lock holds a bag of queue 2, whose job end has
       reached ``mrb_out``, and queue 2 has a second job. ``mrb_out`` holds
       that job end until the record is sent or written, which waits for
       the parked bag. The second job's end then waits in the fetch unit's
       single job end register, so the records and next jobs of the other
       queues wait until the release.
     - high
     - ``mrb_out`` shows on ``job_end_room`` which queues hold no job end,
       and ``mrb_fetch`` loads its job end register only from those queues,
       so a job end that cannot be taken waits in its own queue. The next
       job end of a queue still waits for the record before it, so at most
       two jobs of a queue are in ``mrb_out``, as its ``job[0]`` counters
       require.
     - top-level ``lock_job_end`` on both variants (seeds 1 to 3);
       ``tb_mrb_fetch`` (a job end of queue 2 without room, and the job end
       of queue 5 taken beside it, which fails on the RTL before the fix);
       ``tb_mrb_out`` and ``tb_mrb_out_train``
       (room against the job ends taken and the records out); assertions
       ``mrb_fetch_job_end_room`` and ``mrb_out_record_two_jobs``

Shared resources under a lock wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every shared resource on the path of a bag, a row read, a gradient header
and a job, from the doorbell to the record, was worked through against a bag
or an optimizer update that waits for a locked row. The reading used the
interface specification, the microarchitecture, the test plan, the layout
sizes of the implementation notes and the README, and no RTL. It took
``MrbDefaultCfg``, ``MrbTrainCfg`` and ``MrbLayoutCfg`` (4 queues, 2 slots
per pipe, a window of 16 rows and 64 beats, 8 index chunks, 34 lock entries,
52 hold entries, 2 optimizer tickets and 64 optimizer beats) in turn, with
caps from 1 to the default.

No fault was found in the descriptor read-ahead, the offsets lines of the bag
former, the count entries of ``mrb_tblver``, the fetch output FIFO and its
credits, the hold pools, the lock check and its epochs, the dedup window, the
cache lookups, MSHRs, fills and pins, the read and write IDs, the
accumulators and their drain, the drain order and the stream of ``mrb_out``,
the write port, the intake stage and lanes of ``mrb_optim``, the host share,
the order queue, the lock engine and the release pick. Each of them is held
per queue or per slot, or is freed by an event that never waits for a lock.
A queue whose bags wait keeps its credit and can hold its level's refill for
64 cycles in each round, as the specification allows for a queue that is not
allowed a slot. The drain guarantee below still holds for read data. Every
granted optimizer lock is released without waiting for a lock of another
row, and every held read re-enters once its lock is released, provided
software releases its own locks. Item 7 of the guarantee claimed more than
the design gave until the job end case was fixed, as the last row says.

The cases below were found from the documents. Those whose last column
names a test have since been run.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``mrb_train``, FP32 table of dimension 16. Software locks rows 0 to
       31. Queues 2, 4, 5 and 6 each run an SGD job of 30 segments on rows 0
       to 29, and once their 120 headers have reached the optimizer, queue 3
       runs an SGD job of 20 segments on rows 1000 to 1019. The 120 headers
       take 120 of the 128 tickets and a small part of each ring. The first
       96 of their locks fill the optimizer's share of the lock table behind
       the host locks, and the 97th waits at the head of the in-order
       optimizer intake of ``mrb_rowlock``. The locks of queue 3's first
       eight segments wait behind it, and its later segments find no
       ticket, so queue 3's job waits for the releases although it needs no
       locked row. Neither the tickets nor the rings have run out, so
       retiring them out of order does not reach this case.
     - high
     - Fixed in two parts. ``mrb_optim_lock`` keeps one optimizer lock of
       a row at a time: a ticket whose row a live ticket already has waits
       behind it in a chain and places its lock after that ticket's
       release, and the other tickets place theirs round robin, so the
       waiting segments of one row hold one entry of the share. Their
       tickets and ring blocks are bounded by ``mrb_out_credit``, which
       keeps one ticket for every queue with no segment in the optimizer
       and, while there is such a queue, the blocks of an FP32 row of
       dimension 512 in the gradient ring and in each port's row ring. A
       queue with segments in the optimizer never takes from that part.
     - Top-level ``lock_grad_hot`` (fails before the fix at every seed
       with more than 96 segments on the locked row), ``lock_grad_queues``
       (two queues waiting on two locked rows) and ``lock_grad_wide``
       (dimension 512) on ``mrb_train``. ``tb_mrb_optim`` holds the
       grants of one and of two hot rows while 104 of their updates wait,
       ``tb_mrb_out_train`` withholds one queue's completions, and the
       ``mrb_out_credit`` proof checks the kept part
       (``mrb_out_credit_take_reserve``).
   * - The fix proposed for the open job end case takes job ends into
       storage of ``mrb_out`` per queue. Queue 2's job N has a bag parked on
       a host lock, and its job N+1 of four bags of other rows dispatches
       and ends. If the queue's storage takes job N+1's job end beside job
       N's, ``mrb_fetch`` loads job N+2 two cycles later, and its bags carry
       the ``job[0]`` of job N, whose counter is still open, so job N's
       record also counts job N+2's bags. If it has no room, job N+1's job
       end waits in the shared register as it does now.
     - high
     - Does not arise. The job end case was fixed without storage in
       ``mrb_out``: ``mrb_out`` keeps one job end per queue and shows which
       queues have room, and ``mrb_fetch`` keeps job N+1's end in that
       queue's own state until job N's record has left. Job N+2 is loaded
       only after that, so at most two jobs of a queue are in ``mrb_out``
       (``mrb_out_record_two_jobs``).
     - Top-level ``lock_job_end`` on both variants (queue 2 with a parked
       bag in job A and a second job B, queues 0 and 1 with three jobs
       each under the lock)
   * - Software locks row 17 of an FP32 table of dimension 16, with a
       memory latency of 400 to 416 cycles. Queue 0 posts one bag of 20,000
       distinct int64 rows with row 17 at position 2,000. Running alone,
       its index reads run up to 64 chunks ahead, and it parks on row 17
       holding them. Queue 1 then posts four bags of 16,384 distinct int64
       rows, at least one of which takes a slot on the parked bag's pipe. A
       slot that holds a chunk takes another only while the pool has two
       more free chunks than empty slots, which never holds while the
       parked slot keeps 64 of the 128. Every other bag of that pipe then
       reads one chunk of eight indices at a time, about 8 rows per 410
       cycles instead of one row per cycle, for the whole lock. Gradient
       segments use the same pools and slow the same way. At
       ``MrbLayoutCfg`` the parked slot keeps two of the four chunks and
       the other slot gets one.
     - medium (no stop)
     - Open, found from the documents and not run. Issue no index or
       weight read for a parked slot, and give back the chunks behind its
       head chunk that no pick has reached, to be read again after the
       unpark. Keeping a floor of read-ahead chunks for slots without a
       held read would also reach it. The specification should then give
       the rate left to bags of other queues while a lock is held.
     - Not covered. Top-level ``lock_index_pool`` with the stimulus above,
       which fails when queue 1's bag on the parked pipe issues fewer than
       0.5 rows per cycle while the lock is held (``lone_bag`` measures
       0.99 without it).
   * - Software locks row 17 of an FP32 table of dimension 512, with a
       memory latency of 400 to 416 cycles. Queue 0 posts deterministic
       bags of 12 rows with row 17 first. The head of a parked bag is the
       held read, and its next rows reserve window space, return and wait
       for the head, so eight rows of 32 beats fill the 256 beats of the
       pipe's window for the whole lock. Queue 1 then posts deterministic
       SUM bags of 32 distinct rows of another table of the same shape.
       Only the head row of a bag may issue without window space, so each
       of its bags on that pipe takes 32 memory latencies, about 13,000
       cycles instead of about 500. Gradient segments are deterministic
       WSUM bags in the window accounting and get one entry per memory
       latency. At ``MrbLayoutCfg`` two reserved rows fill the 64 beats.
       The lock tests use a memory of 1 to 6 cycles, where head-only issue
       costs little.
     - medium (no stop)
     - Open, found from the documents and not run. Keep a floor of window
       rows and beats for slots without a held read, as the index chunk
       pools keep a chunk for each empty slot, or limit the window space of
       one slot so that parked slots cannot take all of it. The
       specification should then give the rate left to deterministic bags
       of other queues while a lock is held.
     - Not covered. Top-level ``lock_window`` on both variants with the
       stimulus above, and on ``mrb_train`` a gradient job of 32-entry
       segments on queue 3 beside it. It fails when queue 1's bags or queue
       3's segments take more than four times as long as in the same run
       without the lock.
   * - ``MrbLayoutCfg`` has 2 optimizer tickets and 16 row ring beats per
       port for 4 queues. An FP32 Adagrad segment of dimension 128 whose row
       the host holds keeps a ticket and 9 of the 16 row beats of its port,
       so no other such row fits that port, and a second segment on a held
       row takes the last ticket and stops the gradient jobs of every
       queue. A fix of the open ticket case that keeps tickets or ring space
       for each gradient queue cannot give 4 queues a share of 2 tickets.
       The elaboration checks accept the configuration.
     - low (layout configuration only)
     - Open in part. With the kept part a queue whose segments wait
       holds one ticket, and the ring reserve is the whole ring, so each
       queue has at most one segment in the optimizer while another queue
       has none. Gradient jobs of other queues go on while one queue's
       segments wait. Segments of two queues that wait take both tickets
       and stop the other queues, and the implementation notes say that
       ``MrbLayoutCfg`` keeps the promise for one waiting queue only.
     - ``tb_mrb_out_train`` at 4 queues and 8 tickets (not the 2 of
       ``MrbLayoutCfg``). No bench is built at ``MrbLayoutCfg`` itself.
   * - Item 7 of the drain guarantee says that parked bags never stop the
       dispatch of another queue. In ``mrb_train`` the open job end case
       stops it: another queue loads its next job only after its job end
       is taken, which waits in the shared register behind the parked
       queue's job end.
     - low (document)
     - Item 7 now names the per-queue wait of a job end that ``mrb_out``
       cannot take, with the job end case fixed.
     - ``lock_job_end``

The questions below could not be settled from the documents.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Question
     - Answer
   * - In ``mrb_infer``, does ``mrb_out`` take the job end of a queue's
       second job while the first job's record waits for a parked bag?
     - No, it held the job end until the record had left, as in
       ``mrb_train``: ``lock_job_end`` failed on both variants before the
       job end case was fixed, and passes on both with the fix.
   * - Does the index read arbiter leave out a parked slot?
     - Open. The index chunk case above holds either way, through the
       reads taken before the park.
   * - Does the record round robin of ``mrb_train`` offer a due queue
       whose counter is not zero, so that a gradient record waiting for a
       held row would hold the record client?
     - Not stated. ``lock_slots_optim`` writes queue 1's record while queue
       2's due gradient record waits for its held row read, and it passes,
       which suggests that the pick tests the counter.
   * - Does ``mrb_optim_report`` give ``grad_done`` of a skipped segment
       while an older ticket waits for its lock, or in ticket order?
     - Open. A skipped segment takes no ticket, and the documents give its
       completion queue only as four entries of the count pool. A gradient
       job on queue 3 whose every segment is out of range under the skip
       policy, beside a segment of queue 2 on a row that the host holds,
       would decide it.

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
   path. A bag with a parked request issues at most eleven more reads, and
   each pipe's hold pool has room for twelve held reads of every slot, so it
   never fills.
7. Slots are freed in per-queue dispatch order, and the oldest bag of every
   queue holds its slot, so output drains and slots return. A bag parked on
   a lock keeps its slot, and one slot is kept for every queue with no bag
   in flight. A job end that ``mrb_out`` cannot take yet waits in its own
   queue's state in ``mrb_fetch``, so parked bags never stop the dispatch
   or the records of another queue.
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
