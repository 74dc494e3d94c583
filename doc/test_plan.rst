Test plan
=========

The block is verified at two levels. Each hard unit has a self-checking
testbench of its own in ``dv/unit/``, with an independent model written in
the testbench. The top level is verified by ``dv/tb/tb_mrb_infer.sv`` and
``dv/tb/tb_mrb_train.sv`` against
one transaction-level reference model written from the interface
specification. Every test starts from random initial state with assertions on
and ends with one ``PASS`` or ``FAIL`` line. A cycle watchdog fails any hang.
``make test`` runs all of them on fixed seeds.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - Unit
     - Main checks
   * - ``tb_mrb_regs``
     - ``mrb_regs``
     - every register's reset value and access type, PSLVERR cases, commit
       and lock waits, interrupts, queue idle bit, intake hold (exact for a
       consumer that stays or steps by one, high in the cycle after any other
       change), resets in mid-traffic
   * - ``tb_mrb_qsched``
     - ``mrb_qsched``
     - every decision against a model of the level choice and the per-level
       wait, weighted fairness by rows, pause, reweight, caps, slot
       uniqueness, withdrawn offers refunded, completion ring hold, refills
       past paused and capped queues in credit, credit after every refill,
       charges of 131,071 rows within the fairness bound, descriptor reads
       and ``queue_busy``, the slot kept for each queue with no bag in
       flight while one queue keeps every slot it takes
   * - ``tb_mrb_qsched_wait``
     - ``mrb_qsched``
     - a lower level is served while a level waits for a queue in credit
       between two offers, and the wait ends within 64 cycles while every
       slot is in use and the lower level takes each freed slot
   * - ``tb_mrb_fetch``
     - ``mrb_fetch``
     - every index issued or retired exactly once, addresses, weights,
       range policies, poison and stops, job ends, parking (at most nine
       rows of a slot after its ``park`` pulse, and a slot parked with the
       output FIFO full of its rows while a bag of another queue on the
       same pipe finishes), window credits,
       ``bag.poisoned`` and the dimension 8 of a bag on a descriptor that is
       not valid, stops at an empty bag, a commit that leaves the descriptor
       not valid, jobs on tables the build lacks with a ``mrb_tblver`` at
       eight tables watching ``snap_table`` and ``snap_take``, a job end of
       a queue without room in ``mrb_out`` while the job end of another
       queue is taken beside it, and no job end offered without room
   * - ``tb_mrb_tblver``
     - ``mrb_tblver``
     - versions, count pool, watermarks, commit every cycle, 128 superseded
       versions held, three release lanes, registered snapshot and
       descriptor reads, takes in the cycle their table's commit fires
   * - ``tb_mrb_rowlock``
     - ``mrb_rowlock``
     - no read of a locked row passes, lock acknowledge after the older
       epoch drains, held reads resume, invalidation before release,
       optimizer tickets, host and optimizer shares, grant order on one row,
       the hot-row wait bound, ghost relock, no second park, a lock compared
       as its predecessor is freed, reads passed as a lock starts blocking,
       locks of two rows starting in consecutive cycles, no host command
       taken in an acknowledge cycle while the next one waits on the port,
       one park and one unpark per slot however many of its reads are held
   * - ``tb_mrb_rowlock_share``
     - ``mrb_rowlock``
     - a host relock at the host share is acknowledged, and 64 slots that
       each park twelve reads of one locked row leave a read of another row
       passing on both pipes
   * - ``tb_mrb_cache``
     - ``mrb_dedup``, ``mrb_cache``
     - every request served once with its own row and version, followers,
       merges, invalidation, victim preference, direct requests, hot-set hit
       rate with eight ways (fails below 95%)
   * - ``tb_mrb_cache_race``
     - ``mrb_dedup``, ``mrb_cache``
     - the protocol model counterexamples as directed races, and two fills
       meeting on one data RAM
   * - ``tb_mrb_axim``
     - ``mrb_axim``
     - burst splits, scale beat first, ID reuse, errors mid-burst
   * - ``tb_mrb_fp``
     - ``mrb_fp_add``, ``mrb_fp_mul``, conversions
     - millions of operands against a C reference, every binary16 pattern
   * - ``tb_mrb_dequant``
     - ``mrb_dequant``
     - every format, subnormal FP16, scale and bias edge cases
   * - ``tb_mrb_pool``
     - ``mrb_pool``
     - arrival bound, deterministic bit exactness, retire runs, throughput,
       lone bags of dimensions 8 to 512 in every mode and both orders, a lone
       BF16 bag of dimension 128 taken at one beat per cycle (fails below
       90% of cycles, rows whole or mixed), vectors with copies drained
       back to back, late beats of a split row (below), bags poisoned at
       open with and without rows (fails when no empty one was drawn)
   * - ``tb_mrb_out``
     - ``mrb_out``
     - per-queue order, packing, conversions, MEAN scale, records, MEAN at
       full rate (fails below 0.95 vectors per cycle), a lone SUM bag that
       leaves its queue's head in the cycle the first bag of a MEAN job is
       pushed there (fails when the pop and push do not meet)
   * - ``tb_mrb_out_train``
     - ``mrb_out`` with ``Train``
     - vector runs, strobes, record placement and order, record after every
       vector write, error codes, gradient hand-off, optimizer credit (below)
   * - ``tb_mrb_axim_write``
     - ``mrb_axim`` write side
     - bursts, 4 KiB splits, whole-burst buffering, reordered B, errors per
       run, all clients at once, optimizer reads, reset in mid-traffic
   * - ``tb_mrb_fp_div``
     - ``mrb_fp_div``
     - 400,000 quotients against the host's IEEE division, special values,
       subnormal ties, exact latency
   * - ``tb_mrb_fp_sqrt``
     - ``mrb_fp_sqrt``
     - about two million roots against the C library's ``sqrtf``
   * - ``tb_mrb_optim``
     - ``mrb_optim``
     - every written byte of SGD and Adagrad updates on FP32, BF16 and FP16
       rows of dimension 8 to 512 against a C reference, shared rows, read
       and write errors, skipped bags, bags poisoned at dispatch whose
       header has no error flag, resets in mid-traffic, update rate, headers
       sent only against the returned credit, one row's lock acknowledge
       held while 384 other rows complete, every ticket and ring block
       returned and free in the unit once the rows have finished
   * - ``tb_mrb_bfm``
     - testbench models
     - memory and stream sink protocol checks flag bad traffic

The optimizer model of ``tb_mrb_out_train`` keeps the space of every
gradient header it takes (a ticket, ``ceil(dim / 16)`` gradient beats and
the row's beats in the bag's format on its port, each rounded up to blocks of
four beats) in an optimizer of 8 rows and 256 beats behind four queues, and
fails on a header beyond it. It gives the space back with each ``grad_done``
on ``credit``. Twice in a run it holds every ``grad_done`` for 4,000 cycles,
as a row behind a host lock would, and the bench counts the vectors written
while a finished gradient bag waits for space. It fails when none was. A bag
also waits for space when its queue has bags in the optimizer and it would
take the space kept for idle queues.

Two cases at the end withhold the ``grad_done`` and credit of queue 0 alone,
as rows that never finish. Queue 0 runs a gradient job of 16 bags, of random
shapes in the first case and FP32 rows of dimension 512 in the second. Once
its bags are pooled and its headers have stopped, the bench fails when fewer
tickets are free than there are idle queues (three), when the gradient ring
or a row ring has fewer than 8 blocks free, or when queue 0's next bag would
have left all of that free. A gradient job of 8 bags on queue 1 must then
finish within 10,000 cycles, and queue 0 must send nothing meanwhile.

The split-row case of ``tb_mrb_pool`` runs four rounds. A deterministic
BF16 bag of two rows returns the first beats of its second row, which wait in
the reorder window, and then its head row, so the window drains those beats
and frees the row's last buffer. Filler bags whose head row is held back then
fill the window, one bag at a time, until a beat of a filler row that has a
later beat behind it stands in that buffer. Only then do the late beats of the
split row arrive, after which the filler bag is released. The bench follows
the window's buffer writes and drains (``write_ptr`` and ``drain_ptr`` of
``mrb_pool_window``) to know when the buffer has been taken, and fails when no
filler takes it within 64 bags or when a late beat meets no such buffer. Every
vector is checked bit for bit against the bench's index-order sum. With the
link write of a drained row put back (mutant m49), this case fails.

Top-level tests
---------------

The list is ``dv/tests/infer.list``. It covers one and sixteen queues, both
ports, every legal dimension, every row format, every pooling mode and output
format, empty bags, bags of one row, a bag of 65,535 copies of one row,
stream backpressure, SLVERR and DECERR in the middle of a burst, errors on
descriptor, offset, index and weight reads, each range policy, reset in
mid-traffic, an access in the first cycle after reset, commits and row
patches while jobs run, and random mixes. ``numpy_dump`` and ``model_dump``
hand vectors to ``dv/py/check_numpy.py``, which recomputes them with NumPy and
ml-dtypes.

The port models check the reset rule of every run. The host model fails a
run in which PREADY is high while ``rst_n`` is low or at either of the two
rising edges after its release, the memory model does the same for ARVALID
and RREADY, and the stream sink for TVALID.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Stimulus
     - Checks and cover condition
   * - ``reset_mid``
     - reset while four queues run, once a read is outstanding, then a
       doorbell in the first working cycle
     - the new job correct, registers at their reset values; fails when no
       read is outstanding within 10,000 cycles
   * - ``reset_apb``
     - three resets while four queues run, each once a read is outstanding.
       During each reset the host presents a write (``IRQ_MASK``, a queue's
       ``CONFIG``, ``COMMIT``) and holds its access phase until the first
       edge after the release, then reads the register that the write
       would change in the first working cycle.
     - PREADY low throughout, the written register and ``EVENT_STATUS`` at
       their reset values, a final job correct; fails when no read is
       outstanding at a reset
   * - ``reset_regs``
     - After the first reset, and again after a reset in mid-traffic that
       follows writes to ``IRQ_MASK``, two commits, a lock, four completed
       jobs and one aborted by an index out of range, every register of the
       map is read: the global registers, all twelve counters, every queue
       and every table.
     - the values of the register map (``ID``, ``HW_CONFIG``, ``ERR_BAG``
       0xFFFFFFFF, ``STATUS.idle`` 1, and 0 for every other register,
       ``COUNTER[11]`` at most the cycles since the release), PSLVERR and 0
       on the holes of the map and on tables past the last; fails when the
       state before the reset was not changed or no read is outstanding
   * - ``window_split_row``
     - Six rounds of a deterministic bag of two FP32 rows of dimension 64,
       the second of which crosses a 4 KiB boundary after two beats. The
       memory holds the first row and the second row's last two beats, so
       its first two beats wait in the reorder window. It then returns the
       first row, so the window drains those two beats, and keeps the last
       two for 1,300 to 3,700 cycles while two batches of deterministic bags
       of another table pass through the window (return jitter of 1,500
       cycles). A warm-up of the same traffic uses every window buffer once
       before the first round. The late beats reach a window entry whose
       written beats have all drained, whose last buffer the window may
       since have given to another row.
     - every vector against the reference model, deterministic results bit
       for bit, and the pool's assertions; fails when the held beats return
       early or when any wait runs past 20,000 cycles
   * - ``commit_next_bag``
     - one queue with a cap of one bag in flight runs 400 one-row bags of
       distinct FP32 rows (one beat each) while its table is committed to
       fresh memory eight times
     - the bag whose row beat is the first one returned after the host has
       read the acknowledge was in flight at the acknowledge, so no read of
       the old version may follow that beat; fails when no commit meets a
       bag of the old version in flight
   * - ``bad_desc_dims``
     - lookups of bags {1, 2} and {3} on FP32 descriptors of dimension 0, 4,
       520 and 1016 with a stride of 64, each followed by a good job on the
       same queue
     - ``BAD_DESC`` with bag 0 in the record and ``ERR_BAG``, bag 0 as one
       beat of 8 elements in error, any later bag in error, in
       ``mrb_train`` no write past the 8 elements from ``output``, the good
       job correct; fails when a record is 60,000 cycles late
   * - ``bad_desc_empty``
     - as ``bad_desc_dims`` with bags {} and {3}, on format codes 5 and 7,
       FP32 of dimension 12, FP32 of dimension 16 with a stride of 96, FP32
       of dimension 32 with a stride of 64 and INT4_RW with a stride of 0
     - as ``bad_desc_dims``
   * - ``shape_empty``
     - Four lookup jobs of 40 bags on an FP32 table of dimension 24. The
       memory holds the offsets line that bag k needs, for k of 1, 17, 39
       and 9, while the host commits dimension 16, so bag k is the first
       bag on the new dimension. Bag k is empty in the first three jobs.
     - bags before k correct, bag k in error with dimension 16 (in
       ``mrb_train`` no more than those elements written at its address),
       ``SHAPE_CHANGE`` with bag k in the record and ``ERR_BAG``; fails
       when the dispatch count does not stop at k
   * - ``commit_bad_desc``
     - as ``shape_empty``, with commits of dimension 0, format code 7, a
       stride of 64 under 96 row bytes and dimension 12
     - bags before k correct, bag k in error as 8 elements (in
       ``mrb_train`` no more than those written at its address),
       ``BAD_DESC`` with bag k in the record and ``ERR_BAG``

Throughput, commits, queue policy and corner cases
--------------------------------------------------

The throughput tests run the target traffic: 16 queues, one job of 64 bags
each, pooling factor 32, indices uniform over 4,194,304 rows, a memory
latency of 400 to 416 cycles with random return order and interleaving, and a
stream that is always ready. Read-beat slot use is the share of cycles with
an R beat accepted, measured on each port after the first 4,000 beats until
three quarters of the vectors have left, over at least 20,000 cycles. A test
fails when either port is below its target, or when a queue has output all of
its bags before the window closes.

The queue policy tests run the same memory with FP32 rows of 1 KiB or 2 KiB,
so that the ports and not bag forming limit dispatch. The 128 accumulator
slots then stay full, a bag is granted only when a slot frees, and every
queue under test has its next bag formed long before that. This is the
condition under which the specification promises strict priority and
weighted shares. Every measuring window also requires at least 90% of the
read-beat slots used on both ports and more than 130 bags left in every
measured queue, and fails when either does not hold. A vector leaves
thousands of cycles after its grant, so each window opens only after the
slots have turned over.

Shares are measured on the rows of the vectors output in a window of a set
number of rows, 1,500 for each unit of the weight sum in ``sched_change`` and
36,000 in ``sched_weights``. Each queue's share must lie within 10% of its
weight share. The windows are long because the scheduler refills credit in
whole quanta, so a short window that cuts a refill round can be off by most
of one quantum per queue. The throughput and policy tests read their window
lengths, targets and tolerances from plusargs (``SCHED_WINDOW``,
``SHARE_TOLERANCE``, ``SCHED_SLOTS``, ``JOB_BOUND`` and ``LONE_TARGET``), so a
run with a wrong expectation can show that each check fails.

The tolerance is not much wider than the short-window bound of the interface
specification (section Queue scheduling). For queue 0 of ``sched_change``
(weight 1, bags of 24 rows, 1,500 rows expected in each window) that bound
allows 132.5 dispatched rows of error against the 150 rows that 10% allows,
and the test counts output rows, which differ from dispatched rows by the
bags in flight at the ends of the window. A design that meets the
specification can therefore fail a window by a small margin. The largest
error at seed 1 on ``mrb_infer`` was 6.4%, for queue 1 after the resume
(``make test TEST=sched_change``).

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Checks
     - Figure and target
   * - ``perf_arrival_bf16``
     - BF16 rows of dimension 128, arrival order, SUM
     - read-beat slots used on each port, at least 90%
   * - ``perf_determ_bf16``
     - as ``perf_arrival_bf16`` in deterministic order
     - read-beat slots used on each port, at least 75%
   * - ``perf_int8``
     - INT8_RW rows of dimension 128 with a stride of 192 bytes (three
       beats), arrival order
     - read-beat slots used on each port, at least 90%
   * - ``perf_int4``
     - INT4_RW rows of dimension 128 with a stride of 128 bytes (two beats),
       arrival order. These rows are compute-bound at half a port's
       bandwidth, so the target is 90% of that half.
     - read-beat slots used on each port, at least 45%
   * - ``commit_load``
     - Fifteen queues run the arrival-order target traffic, each on a BF16
       table of its own, while the host commits a sixteenth table every
       1,200 to 1,800 cycles to fresh memory with other contents, patches
       one of its rows after every third commit, and posts a job on that
       table after each acknowledge. The same jobs run first without commits
       or patches, after a reset, with the random generator seeded alike at
       the first doorbell of each run. Every job posted after an acknowledge
       must read only the new version or a later one.
     - read beats of each other queue's table on both ports, from 8,000 to
       48,000 cycles after the first doorbell, at least 85% of the count
       without commits; every acknowledge within 64 cycles of the ``COMMIT``
       write (checked by the host model, which allows three cycles for its
       poll)
   * - ``sched_priority``
     - A level 3 queue with 300 bags of 16 rows of 2 KiB is running when a
       level 2 and a level 0 queue get jobs. Every row of the test belongs
       to one bag, so a bag is surely in flight from its first row read to
       its last row beat, and a queue that has output ``k`` bags by a cycle
       has had the last row beat of its first ``k`` bags before it. Each
       lower-level queue must take its kept slot while level 3 still has
       bags to dispatch, that is while level 3 has output fewer than its
       300 bags less the 115 it can hold.
     - bags surely in flight at any first row read, at most 115 (128 slots
       less the 13 queues that never have a bag); read-beat slots used on
       each port under level 3 until the first level 2 vector, at least 90%
   * - ``sched_weights``
     - Four queues of one level with weights 1, 2, 4 and 7 and bags of 32,
       8 to 40, 12 and 16 rows of 1 KiB
     - each queue's share of rows within 10% of its weight share, over
       36,000 rows that start once 6,000 rows have been output
   * - ``sched_change``
     - Four queues with weights 1, 2, 2 and 3 and bags of 24, 8 to 40, 16
       and 20 rows of 1 KiB. Queue 3 is paused, resumed and then reweighted
       to 6 in mid-traffic, with 4,000 rows output to settle after each
       change.
     - shares within 10% of the weights in each of four windows, at most
       128 bags of the paused queue after the pause
   * - ``commit_mshr``
     - Sixteen hot FP32 rows read by four queues, so the second touch
       allocates. The table is committed to fresh memory right after the
       16th to 22nd read of the current version, with a memory latency of
       800 cycles, six times. Jobs posted after each acknowledge must read
       only the new version. The cache counters must show hits or merges.
     - version of every bag of the later jobs, bit-exact or bounded results;
       in each round at least one read of the old version outstanding at the
       memory when the ``COMMIT`` write starts
   * - ``patch_evict``
     - 24 rows of one cache set, found with the cache's set function, are
       read by four queues so the set keeps evicting, and one of them is
       patched in mid-traffic, three times in three sets. The lock is
       requested only while the memory holds a read of another row of the
       set that is not that row's first read, which the cache allocates into
       the full set. Jobs posted after the release acknowledge must see the
       new row.
     - row contents of every bag against the old and new row; in each round
       at least one locked cycle with such a fill outstanding, counted from
       the memory model's request log
   * - ``repeat_row``
     - One row repeated 65,535 times in a bag, and twice in a second bag,
       under SUM and MEAN in deterministic and in arrival order, on FP32
       rows of dimension 16. The rows hold elements whose sum overflows
       binary32, elements whose sum lands within the error bound of the
       largest binary32 value, large elements that do not overflow and
       ordinary ones. ``big_bag`` covers MAX in arrival order.
     - deterministic results bit for bit, arrival results within
       ``(P + 1) * 2^-24 * sum |x_i|`` or the infinity that the
       specification allows
   * - ``special_values``
     - Lone rows and bags of two to four rows of one FP32 table of dimension
       16 under SUM, MEAN, MAX and WSUM in both orders, and under SUM with
       BF16 and FP16 output. The rows hold +2^127, -2^127, +2^127 in one
       element, two pairs of opposite signs at 2^127 in another, the NaNs
       0xFFC00000, 0x7FC00001 and 0x7F800001, both infinities, -0.0 and the
       smallest subnormal.
     - every vector against the reference model, deterministic results bit
       for bit, every NaN canonical, overflow only where the specification
       allows it
   * - ``max_zero``
     - MAX under the zero policy in both orders, on FP32 tables of dimension
       16 and 128 whose rows 0 to 31 are negative, with row 7 at -3.0 and row
       8 at -0.0. The bags are empty, an out-of-range index with row 7 in
       either order, negative rows alone, out-of-range indices alone, row 8
       with and without a zero row, and 24 negative rows with and without a
       zero row at the end.
     - every vector bit for bit against the reference model, which is first
       checked to give +0.0 for the zero row with row 7 and with row 8, and
       -0.0 for row 8 alone
   * - ``fold_lone``
     - Every mode in both orders under the zero policy, on FP32 tables of
       dimension 8 (one accumulator word) and 128. The bags are a lone row of
       -2.0, a lone row of -0.0, a lone zero row, -0.0 and a zero row in
       either order, -2.0 and a zero row, zero rows alone, an empty bag, a
       lone negative row, 20 negative rows and a zero row, and eight -0.0
       rows with and without a zero row.
     - every vector against the reference model, deterministic and MAX
       results bit for bit; the model is first checked to give +0.0 for
       -0.0 with a zero row in every mode
   * - ``mean_copies``
     - MEAN in arrival order on one queue, so that the rows of a bag meet at
       the pipe input and fill the accumulator copies. Bags of 8 to 48 rows
       of BF16 (dimension 128), FP32 (64) and FP16 (256), about a third of
       them one hot row, with zero rows and empty bags among them.
     - every vector within the error bound of the specification after the
       reciprocal scale
   * - ``slot_reuse``
     - 96 arrival-order bags of up to 32 FP32 rows of dimension 64 run
       alone, then deterministic bags of dimension 512 and 64 take the slots
       they left. Three more rounds run arrival and deterministic jobs of
       both dimensions side by side on four queues.
     - every vector against the reference model, deterministic results bit
       for bit
   * - ``slverr_commit``
     - SLVERR on the second beat of a row's first four-beat burst and of
       another row's second burst, three times with both orders. The memory
       holds the burst with the first error beat once its latency has passed,
       and returns it first when the ``COMMIT`` write of the same table
       starts, 0, 2 or 4 cycles later by round.
     - the error beat returned within 12 cycles after the ``COMMIT`` setup
       phase, from the memory model's log; bags in error exactly where the
       version they read has the error, the record's first bad bag, and
       ``ERR_STATUS``, ``ERR_BAG`` and ``ERR_TAG`` of the first failed job
   * - ``job_stream``
     - 64 jobs of one bag of 8 BF16 rows on one queue, with a memory
       latency of 400 to 416 cycles, every vector checked
     - cycles per job from the 10th record to the 64th, at most
       ``2 * (L + J) + 96`` (928)
   * - ``lone_bag``
     - One bag of 16,384 distinct BF16 rows of dimension 128 over 4M rows,
       alone in the block, so one pipe and its port serve it
     - read-beat slots used on that port from the first 4,000 beats to
       three quarters of the bag's beats, at least 90%
   * - ``queue_move``
     - Queue 0 is disabled in the middle of a job of 400 bags with two more
       jobs in its ring, then enabled again. Twice more it is disabled once
       its jobs are done, gets five or six doorbells while disabled, and has
       its ring moved to new memory with the pending descriptors copied to
       their new slots, first from 8 to 16 entries and then from 16 to 8
       across the wrap of the ring index, before it is enabled and gets
       three more jobs. Queue 1 runs throughout. In ``mrb_train`` the
       completion ring moves with the job ring, once every record has been
       read back.
     - ``STATUS.idle`` 0 and no new vector while the job is cut, 1 once the
       disabled queue is done and after doorbells, ``CONSUMER`` still while
       disabled, no read of a ring that is disabled or left behind, every
       job exactly once with its vectors and record, ``CONSUMER`` and
       ``CPL_COUNT`` at 20 jobs
   * - ``sched_wait_full``
     - Eight level 0 queues hold every slot not kept for an idle queue, with deterministic bags of 48
       one-beat rows (memory latency 200 to 216 cycles). On level 3, queue 0
       (weight 255) has three jobs pending while the memory holds the
       offsets read of its first, so it has credit and its next bag is late.
       Queue 1 (weight 1) has bags of exactly its quantum, 32 distinct rows
       each, so every grant spends its credit.
     - In each of four rounds, queue 1's next bag must have its first row
       read before ``L + J + 100`` cycles after the third level 0 vector
       that follows the wait bound. The bound is 64 cycles after the first
       level 0 vector (a freed slot, so a decision) after the first row read
       of queue 1's previous bag. At least 120 bags must be in flight
       (``COUNTER[0]`` less the vectors seen) at the start of each round.
   * - ``lock_full``
     - Software locks 32 rows while lookups of other rows run, then asks
       for a 33rd, relocks a held row, asks for the 33rd again, releases
       one lock and, right after reading its acknowledge, locks the 33rd
       row. A job that needs a locked row is posted while the locks are
       held.
     - The 33rd ``LOCK_CMD`` write completes within 16 cycles of its setup
       phase with PSLVERR, sets ``LOCK_STATUS[3]`` and leaves bits [2:0]
       clear, a job of that row
       completes while 32 locks are held, the next command taken clears the
       flag, the lock after the release is acknowledged, no locked row is
       read, and the job of a locked row completes only after its release.
       Every wait of the host is bounded and fails the run.
   * - ``lock_slots``
     - Software locks row 17 of an FP32 table of dimension 16 and writes new
       contents into it. Queue 0 then gets 276 bags, each of row 17 and one
       other row, and 3,000 cycles later queue 1 gets ten bags of two other
       rows. The memory answers reads and writes in 1 to 6 cycles.
     - 113 bags in flight when queue 1 posts (128 slots less the 15 queues
       with none), queue 1's job complete within 8,000 cycles of its
       doorbell while the lock is held, no vector or record of queue 0 and
       no read of row 17 before the release, then both jobs complete and
       every bag of row 17 sees its new contents
   * - ``lock_slots_shared``
     - As ``lock_slots``, with 100 bags on each of queues 0, 2 and 3 that
       all hold row 17 once or twice among up to three other rows, and two
       jobs on queue 1
     - 115 bags in flight when queue 1 posts, then as ``lock_slots`` for
       every queue
   * - ``lock_mix_levels``
     - Software locks row 17 of a BF16 table of dimension 64 or an INT8_RW
       table of dimension 128 while lookup jobs of other rows on queues 1
       (level 0) and 5 (level 2) run. Queues 0 (level 3, cap 24), 3 (level
       2, cap 40) and 2 (level 1, no cap) then get 90 bags each, most of
       them holding row 17 near their start among up to 12 other rows.
       3,000 cycles after the first jobs end, queues 1, 4 (level 3, cap 8)
       and 5 get five jobs of 12 bags of other rows and rows 16 and 18.
     - the first lookup jobs and the later ones complete under the lock
       within 3,000 cycles per job and 500 per bag, 115 bags in flight
       once only the hot queues have work, a request counted in
       ``COUNTER[8]``, no vector of a bag of row 17 before the release,
       then every vector checked
   * - ``lock_mix_tables``
     - As ``lock_mix_levels`` with six weighted queues of one level and two
       locks, row 17 of an INT8_RW table and row 33 of a BF16 or FP16 table,
       placed while bags of both rows are in flight. Lookups read row 33 of
       the first table, row 17 of the second and the rows next to the
       locked ones.
     - as ``lock_mix_levels``, and every bag rung before the locks sees
       the old or the new row whole
   * - ``lock_mix_long``
     - As ``lock_slots``, with 200 bags on queue 0 that each hold row 17
       first and 8 to 16 other rows after it
     - as ``lock_slots``, within 3,000 cycles per job and 500 per bag
   * - ``lock_job_end``
     - Software locks row 17 of an FP32 table of dimension 16 and 5,000
       rows and writes new contents into it. Queue 2 then gets a job of six
       bags, one of them (bag 0 to 5, drawn from the seed) holding row 17,
       and right behind it a job of two to five bags of other rows. 3,000
       cycles later queues 0 and 1 each get two or three jobs of four to ten
       bags of other rows and rows 16 and 18. Bag sizes are drawn from the
       seed, and the memory latency is 1 to 6 cycles or the default one.
     - every job of queues 0 and 1 complete with its record and vectors
       within 20,000 cycles of the first doorbell while the lock is held,
       neither job of queue 2 complete and no vector of its bag of row 17
       or a later bag out, then both jobs complete after the release with
       the new row
   * - ``lock_order_window``
     - Software locks row 17 as in ``lock_job_end``. Queue 0 gets a
       deterministic-order job of 150 bags, more than a pipe's 64 slots,
       each holding row 17 at one of its first five positions among up to
       six other rows. 3,000 cycles later queue 1 gets two or three jobs of
       8 to 16 bags of other rows and rows 16 and 18, in deterministic order
       at odd seeds and in arrival order at even ones.
     - a request counted in ``COUNTER[8]``, queue 1's jobs complete under
       the lock within the bound below, no vector of queue 0 before the
       release, then every vector checked

The bound of 8,000 cycles in the ``lock_slots`` tests is wide on purpose.
Queue 1's jobs need a descriptor, offset, index and row reads of at most 6
cycles each, and their level waits at most 64 cycles at a refill, so they
finish in a few hundred cycles when no row is locked.

The bound of 20,000 cycles in ``lock_job_end`` and ``lock_opt_hot`` is
counted from the first doorbell of the jobs that must complete. Each of their
jobs needs a descriptor, offset, index and row read of at most 432 cycles with
the default memory, and the jobs of one queue run one after the other, so
three jobs take about 6,000 cycles at most.

In ``lock_order_window`` queue 0 holds 113 slots, so queue 1 runs one bag at
a time by the slot rule. Where the parked bags hold the reorder window of both
pipes, each row of a deterministic-order bag can issue only as its bag's head,
one read after the other. The bound is therefore 3,000 cycles per job plus,
per bag, 500 cycles and one read for its indices, plus one read per row, where
a read is the longest memory latency (432 cycles by default, 6 cycles for the
short memory).

The bound of ``job_stream`` follows from the order of reads that a job
needs. Its bag can be formed only once its offsets have been read, and its
rows can be read only once its indices have been read. The descriptor of the
next job can be read while the current one runs, and the rows of one job can
overlap the next job, so two dependent reads remain per job. With a memory
latency L of 400 cycles and a jitter J of 16, each costs at most L + J, and
96 cycles are allowed for dispatch, pooling and the record, which gives 928
cycles per job.

Read beats are counted rather than output rows in ``commit_load``, because
up to 128 bags are in flight and a count of finished bags over the window
is off by as many as are in flight at its ends. A read beat is counted when
it is accepted, so the count has no such error, and each queue's table is
its own so that every beat belongs to one queue.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every test of this table is in both ``infer.list`` and ``train.list``.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - a commit while MSHR fills for the old version are outstanding
     - ``commit_mshr``
   * - a row patch to a line that is being evicted
     - ``patch_evict``
   * - an empty bag under MEAN
     - ``empty_bags``, which runs every mode in both orders with empty bags
       and bags whose every index is skipped, and compares every element
       with +0.0 bit for bit
   * - one row repeated 65,535 times in a bag
     - ``repeat_row``
   * - a NaN that is not canonical in a lone row, and a sum that overflows in
       one order only
     - ``special_values``
   * - SLVERR in the middle of a burst during a commit
     - ``slverr_commit``
   * - INT8_RW rows of dimension 128 with a stride of 192 bytes at the
       arrival-order target
     - ``perf_int8``
   * - INT4_RW rows at half a port's bandwidth
     - ``perf_int4``

Cover points and coverage data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cover points are in ``dv/tb/mrb_tb_cover.svh``. Two of them depend on
exact timing. ``cov_access_after_reset`` counts an APB setup phase in the
first working cycle after a reset, which begins at the third rising edge
after the release (as ``reset_first`` and ``reset_mid`` drive it).
``cov_slverr_commit`` counts a SLVERR beat inside a burst within eight
cycles of a commit acknowledge, before or after it.
``cov_queue_idle`` counts a ``STATUS`` read of a queue with the idle bit
set, and ``cov_ring_move_pending`` a run in which the host has moved a ring
with descriptors pending in it (both from ``queue_move``).

Every top-level run writes its coverage data when it ends, failed or not.
A run that stops on a failed assertion or ``$fatal`` writes it too, from an
exit callback that Verilator runs before it exits. A run stopped by the
wall-clock limit of ``dv/run_tests.sh`` or by a crash writes none, and
``make coverage`` then fails and names the missing file.

Build and run time
~~~~~~~~~~~~~~~~~~

``dv/run_tests.sh`` compiles the generated C++ of the top-level testbenches
at ``-O1`` and of most unit testbenches at Verilator's default ``-Os``. The
unit testbenches of ``mrb_cache``, ``mrb_fetch`` (both benches) and
``mrb_rowlock`` are compiled at ``-O0``, because their builds take minutes
at ``-Os`` and their runs take seconds. Mutant builds use the same levels.
The unit testbenches that a mutant names compile each generated C++ file on
its own, so that a mutant build recompiles only the files its fault changes
and takes the rest from the compiler cache that the unit test build filled.
The top-level tests start longest first, by the run times in
``dv/tests/durations.txt``.

The throughput, ``lone_bag``, ``job_stream`` and ``commit_load`` tests size
their jobs to their measuring windows, with a margin so that no queue runs
dry inside a window. The queue policy tests keep windows of 36,000 rows and
of 1,500 rows for each unit of the weight sum, which the credit bound above
needs, and ``big_bag``, ``repeat_row`` and ``grad_long`` keep the 65,535 rows
and 70,000 entries that they exist to test. These five are the longest tests
of the suite.

Unit netlist in the top-level testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A whole variant has about five million cells after synthesis, too many to
simulate at gate level, so ``make gates-top VARIANT=infer UNIT=name
TEST=test`` runs a top-level test on the variant with one unit replaced by
its synthesized netlist. Every instance of the unit's module takes the
netlist, and the other units and the glue stay in RTL. The unit
is split from the elaborated variant by the scripts of the bottom-up
synthesis and mapped alone (``SYN_UNITS_ONLY=1`` of ``syn/bottom_up.sh``), so
it has the parameters of its instance and goes through the same flow run and
hold repair as in ``make synth VARIANT=infer``. The test runs on that run's
``1_3_repaired.v``. The synthesis folder is
``build/gates_top/<variant>/<unit>/syn``, and a unit whose split design,
constraints and flow settings are unchanged is kept from the previous run.
``GATES_TOP_NETLIST`` names another netlist instead, such as
``build/syn/mrb_infer_bottom_up/<unit>/results/asap7/<unit>/base/1_3_repaired.v``
of a ``make synth VARIANT=infer`` run, and the target fails when that file
is missing. ``VARIANT=train`` works the same way.

``syn/netlist_top.py`` renames the unit's module in a copy of the netlist to
``<unit>_netlist`` and wraps it in a module with the name, parameters and
ports of the RTL module. The instance in the design, the binds of
``dv/tb/mrb_binds.sv`` and the testbench's hierarchical names down to the
unit therefore stay as they are. The wrapper stops the test at time zero
when a port of the instance has another width than the netlist's, which
catches a netlist made at other parameters wherever they change a port. The
build leaves the unit's RTL file out of the variant's file list and adds the
wrapper, the netlist and the RVT cell models of
``$FLOW_HOME/platforms/asap7/verilog/stdcell``. The macro models of
``dv/models`` are in the file list already. ``dv/run_tests.sh`` builds and
runs the testbench as for ``make test``, with the same Verilator options,
random initial state and assertions, and without coverage. The target passes
only on the test's ``PASS`` line, so every check against the reference model
must pass. Without ``TEST`` every test of the variant's list runs on the one
build, and the target passes as ``make test`` does.

The check covers the mapped logic of one unit, with its flops, hold buffers
and macro ports, under the traffic of the tests in the real top level. It
does not cover the following:

- the glue netlist and the netlists of the other units;
- timing, because Verilator ignores the specify blocks of the cell models
  and the simulation has no delays;
- unknown values, because Verilator has two states, so a value that would
  be X shows as a random 0 or 1 (the reset check of ``make gates`` runs the
  netlist from X in Icarus);
- the concurrent assertions inside the unit, which synthesis drops (the
  bound checkers at its ports still run);
- the layout netlist, with its clock tree and resized cells.

The build defines ``MRB_NETLIST_<unit>``, which leaves out the window
monitor bound into ``mrb_fetch_slots`` when that unit is the netlist, because
the monitor reads signals inside it. The testbench also names signals inside
``mrb_cache`` (cover points on its MSHRs and invalidation stage),
``mrb_rowlock`` (its proof checker) and ``mrb_optim`` (the credit check), so
the build fails for these three units.

The width check does not see parameters that leave the ports alone. A
netlist of ``mrb_regs`` at the layout sizes of ``MrbLayoutCfg`` has the same
port widths as the one of ``mrb_infer`` and also passed ``smoke``. In a copy
of that netlist with the inverter of one read data bit replaced by a buffer,
``smoke`` failed at its first register read.

The runs below are of ``mrb_infer``. Both netlists have the cell counts that
the bottom-up synthesis of the variant reports for these units. Each
``smoke`` run passed through ``make gates-top``. The rest of the list ran on
the testbench built for ``smoke``, with the command line of
``dv/run_tests.sh``, two tests at a time beside other jobs on all eight
cores. With ``mrb_qsched`` the runs took about twice their RTL times, and
with ``mrb_regs`` up to four times. Synthesis is the whole run of the unit
from elaboration of the variant to its timing model. The build figures are
those of the Verilator build with four compile jobs, and the peak is that of
the largest process of the build and the ``smoke`` run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Tests passed
     - Synthesis
     - Testbench build
     - Peak memory
   * - ``mrb_qsched``
     - 17,237
     - 73 of 73 (``infer.list``)
     - 801 s
     - 442 s
     - 1.9 GB
   * - ``mrb_regs``
     - 28,379
     - 73 of 73 (``infer.list``), ``sched_change`` on its second run
     - 279 s
     - 621 s
     - 2.1 GB

With ``mrb_regs``, ``sched_change`` was stopped at 1,800 s by the wall-clock
limit of ``dv/run_tests.sh`` in the list run, after its reweighting checks
had passed. Run again alone, with a limit of 4,200 s, it passed in 1,369 s.
Each flop of the cell models is a timed process in Verilator, so the run
time grows with the flops of the netlist (4,565 in ``mrb_regs`` against
1,024 in ``mrb_qsched``). A build with the netlist of ``mrb_fetch_slots`` from ``make synth
VARIANT=infer`` (229,194 cells) was stopped after 46 minutes in Verilator's
front end, at 6.7 GB and before any C++ was compiled, so the larger units
have no result.

Training variant
----------------

``dv/tb/tb_mrb_train.sv`` runs the same test program on ``mrb_train``, with
the tests of ``dv/tests/train.list``. The memory model serves the write
channels as well. It accepts AW and W with random ready, answers each burst
after 60 to 100 cycles in random order across IDs, and applies the data to
the backing store at the B handshake, unless the burst overlaps a range set
to answer SLVERR or DECERR. It fails a burst of more than four beats, a
4 KiB crossing, a wrong WLAST, unknown data under a strobe, a reused ID or
more than 64 writes outstanding, a valid dropped or changed before its
ready, AWVALID, WVALID or BREADY high in reset or in the two cycles after it,
and BREADY low while the port works. Every strobed byte must fall inside a
write window that the host opened: the data bytes of each vector of an output
array (never its padding), the entries of the completion rings, and the data
bytes of the rows and state words that a gradient job may update.

The scoreboard takes every vector from the write data of its bursts, once
answered OKAY, and checks a job when its record write is answered. Vectors
then go through the same checks as stream packets in bag order. A vector that
is not fully written, or that may be in error and matches no allowed result,
counts as a vector in error, since its memory is undefined. The record must
be written at its entry, as one full beat, after every vector write of the
job has its B response. The host reads ``CPL_PRODUCER``, compares every new
record in memory with the one written, and advances ``CPL_CONSUMER``.
``CPL_PRODUCER`` may never count a record whose B response has not arrived.

The reference model plans a gradient job when its doorbell is written: the
segment gradients as deterministic WSUM bags of the gradient vectors, the
range policy, the error responses that the memory will give, and the new row
and state word of each segment, carried from one job to the next of the same
rows. When the record arrives, each updated row and state word in memory must
match bit for bit. A row or state word whose write was answered with an error
may hold old or new bytes. ``dv/py/check_numpy.py --optim`` recomputes the
dumped updates with NumPy and ml-dtypes, including the stochastic rounding.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Stimulus
     - Checks
   * - every test of ``infer.list``
     - as on ``mrb_infer``, with the write ready pattern taking the place of
       the stream backpressure
     - as on ``mrb_infer``; both throughput tests meet the same targets
   * - ``optim_model_dump``
     - SGD and Adagrad on FP32, BF16 and FP16 rows with zeros, subnormals
       and large values, model only
     - the model against NumPy, bit for bit
   * - ``out_slverr``
     - SLVERR on one line of bag 17 of a job, DECERR on bags 30 and 12 of
       another, a third job clean
     - ``OUT_WRITE`` with the lowest failed bag in the record and
       ``ERR_STATUS``, every other vector correct
   * - ``cpl_decerr``
     - DECERR on the record write of the first of two jobs
     - ``OUT_WRITE`` with ``ERR_BAG`` 0xFFFFFFFF and the job's tag,
       ``CPL_PRODUCER`` and ``CPL_COUNT`` still advance, the next job normal
   * - ``cpl_full``
     - seven jobs on a queue of four entries whose records are not
       consumed, three jobs on another queue
     - intake stops at four records with ``CONSUMER`` at 4, two freed
       entries admit exactly two jobs, every record arrives in order and
       the other queue is not held
   * - ``out_overlap``
     - three jobs on two queues with one output array, each posted after the
       previous record was consumed
     - the array holds the last job's vectors
   * - ``reset_writes``
     - reset with writes outstanding and the write ready at 30%, then a
       doorbell in the first working cycle
     - no record of a cut job after the reset, completion registers at 0,
       the new job correct
   * - ``grad_sgd``, ``grad_adagrad``
     - one gradient job per FP32, BF16 and FP16 table with one row updated
       twice, lookups of the rows before and after
     - rows and state bit for bit, the second update reading the first,
       lookups after the record see the new rows, NumPy agrees
   * - ``grad_race``
     - lookups with one hot row per bag in deterministic order while four
       gradient jobs update the hot rows
     - each bag matches the old row or the new row whole, and the new row
       once its doorbell follows the gradient record
   * - ``grad_patch``
     - a row patch of a row that a gradient job updates, at random offsets,
       four times
     - no read of the row while the host holds it, the row ends as the
       patch or as the update applied to the patch
   * - ``grad_lock_dim16``, ``grad_lock_dim128``
     - Software locks row 17 of an FP32 table of 5,000 rows of dimension 16
       or 128. Queue 2 then runs an SGD job of 200 segments of one or two
       entries, segment 0 on row 17 and segment k on row 1000 + k, and 3,000
       cycles later queue 1 posts ten deterministic SUM bags of up to eight
       rows between 100 and 4,099, none of them a gradient row. Memory
       latency is 1 to 6 cycles.
     - The lookup record arrives within 20,000 cycles of its doorbell while
       the lock is held, with its vectors bit for bit. No gradient record
       and no read or write of row 17 come before the release. After it,
       row 17 holds the update of the contents written under the lock, and
       the other 199 rows match the model bit for bit.
   * - ``lock_mix_grad``
     - Software locks row 23 of an FP32 or BF16 table of dimension 32 and
       writes new contents into it, while a lookup job of 120 bags runs on
       queue 1. Queue 2 (level 0) then runs an SGD or Adagrad job of 160
       segments with segment 12 on row 23, and 1,500 cycles later queue 3
       (level 2) runs a gradient job of 60 other rows while queues 4 (level
       3, cap 6) and 1 get lookups of other rows. Memory latency is 1 to 6
       cycles.
     - The second gradient job and both later lookups complete within
       40,000 cycles of their doorbells under the lock, and the first
       lookup within 3,000 cycles per job and 500 per bag. No record of
       the first gradient job and no read or write of row 23 come before
       the release. After it, all 220 rows match the model bit for bit,
       row 23 as the update of the contents written under the lock.
   * - ``lock_grad_hot``
     - Software locks row 23 of an FP32 table of 5,000 rows of dimension 32
       and writes new contents into it. Queue 2 then runs an SGD job of 200
       segments, 20 to 150 of them (drawn from the seed) on row 23 at random
       places and the others on rows 1,000 and up. 1,500 cycles later queue
       3 runs an SGD or Adagrad job of 60 rows from 2,000 on table 0 or on a
       second table (BF16 or FP32, dimension 8 to 128), and queues 0 and 1
       get lookups of rows that no gradient job updates. Memory latency is 1
       to 6 cycles.
     - Queue 3's record and both lookup jobs arrive within 40,000 cycles of
       their doorbells under the lock, bit for bit. No record of queue 2 and
       no read or write of row 23 come before the release. After it, every
       row of both tables, padding included, and every state word match the
       model, row 23 as the updates of the contents written under the lock.
   * - ``lock_grad_widths``
     - As ``lock_mix_grad`` with three tables: row 23 locked and rewritten on
       an FP32 table of dimension 512 or 256, needed by segment 12 of 160 on
       queue 2. Queue 3 runs two jobs of 40 segments on a BF16 table of
       dimension 16 and queue 4 (level 3, cap 6) two on an FP32 table of
       dimension 128, the second job of each repeating half the rows of the
       first, beside lookups of the wide table and of the dimension 128
       table.
     - Both jobs of queues 3 and 4 and the lookups complete within 40,000
       cycles of their doorbells under the lock, and queue 2 only after the
       release. Then every row of the three tables and every state word
       match the model.
   * - ``grad_release_drain``
     - Four gradient queues post three jobs each of 20 to 40 segments, SGD or
       Adagrad per job, 60% of the segments on eight hot rows of an FP32 or
       BF16 table (dimension 32 or 64) and the rest on rows of their own.
       Meanwhile software runs eight rounds in which it locks one to three
       hot rows, holds them 50 to 3,000 cycles without writing and releases
       them.
     - Every record is correct, every job completes within 200,000 cycles
       of the last release, no read or write of a hot row falls between its
       lock and release acknowledges, and every row and state word ends as
       the model gives it.
   * - ``lock_grad_queues``
     - Software locks rows 23 and 24 of an FP32 table of 5,000 rows of
       dimension 16 and writes new contents into both. Queues 2 and 5 then
       each run an SGD job of 160 segments, 100 to 150 of them (drawn from
       the seed) on row 23 for queue 2 and on row 24 for queue 5, at random
       places, and the others on rows of their own. Once the segments of
       rows clear of the locks stop completing, queue 3 runs an SGD or
       Adagrad job of 60 other rows, and queues 0 and 1 get lookups of 40
       and 30 bags of rows that no gradient job updates. Memory latency is
       1 to 6 cycles.
     - Queue 3's record and both lookup jobs arrive within the kept-space
       bound below under both locks, bit for bit. No record of queues 2 and
       5 and no read or write of rows 23 and 24 come before the releases.
       After them, every row, padding included, and every state word match
       the model, rows 23 and 24 as the updates of the contents written
       under the locks.
   * - ``lock_grad_wide``
     - Software locks row 7 of an FP32 table of 1,200 rows of dimension 512
       and writes new contents into it. Queue 2 runs a gradient job of 40
       segments, 30 of them on row 7 at random places. Once its other
       segments stop completing, queue 3 runs a gradient job of 30 rows of
       dimension 512, on the same table or on a second FP32 table of
       dimension 512 (drawn from the seed).
     - Queue 3's record arrives within the kept-space bound below with row
       7 locked, and queue 2's only after the release. Every row and state
       word of both tables then match the model.
   * - ``grad_wide_narrow``
     - Queues 0 and 1 run SGD jobs of 600 segments on an FP32 table of
       dimension 16, queue 0 on rows below 4,000 and queue 1 on rows from
       4,000, and a further job is posted on each whenever fewer than two
       of its jobs are pending. 15,000 cycles later queue 2 runs a gradient
       job of 20 rows of an FP32 table of dimension 512. No row is locked,
       and reads take 1,000 to 1,032 cycles, so every narrow row stays in
       the optimizer for over a thousand cycles.
     - Queue 2's record arrives within the kept-space bound below while
       both narrow queues still have jobs pending. Every row and state word
       of both tables then match the model. The log gives the peak of
       narrow row reads less narrow row writes issued, a lower bound on
       the narrow rows in the optimizer. It was 60 to 66 at seeds 1 to 3,
       so two narrow queues do not fill the optimizer's 128 rows and the
       test does not show the wide queue served from the kept space alone.
   * - ``lock_opt_hot``
     - Queue 3 runs an SGD job of 200 segments of one or two entries, all on
       row 5 of an FP32 table of dimension 32, with the default memory
       latency. Queue 0 meanwhile gets three jobs of 6 to 12 bags of other
       rows, and queue 1 three jobs of 6 to 12 bags, about half of which
       hold row 5 once among up to six other rows. Queue 1 then gets one
       such job every 2,000 to 20,000 cycles, up to ten jobs, while the
       gradient job runs, and one of eight bags once its record is written.
     - Queue 0's jobs complete within 20,000 cycles of the first doorbell,
       before the gradient record. Each bag of queue 1 before the record
       matches the model with row 5 in one of its 201 states (before the
       first update or after any of them), and each bag of the last job
       matches it with the final row. Queue 1's records are read from its
       completion ring. Row 5 matches the model bit for bit after the record.
   * - ``grad_long``
     - one segment of 70,000 entries between two short ones
     - one Adagrad update, bit for bit
   * - ``grad_oor``
     - rows up to 999 after a commit to 500 rows, under each policy
     - rows beyond the count never read or written, ``INDEX_RANGE`` at the
       first such segment under abort
   * - ``grad_keys``
     - lookups of row 91 alongside a gradient job whose entries name
       gradient vector 91
     - both bit for bit
   * - ``grad_retire``
     - a commit to other memory while a gradient job of 60 segments runs
     - once ``RETIRED`` passes the job's version, no read or write of the
       old rows
   * - ``grad_errors``
     - error responses on a row read, a row write, a state read, a state
       write, and a gradient vector read with a later row read error
     - ``OPTIM_MEM`` or ``ROW_READ`` with the lowest segment, memory as the
       specification's table gives it
   * - ``grad_reject``
     - a gradient job with MAX pooling, and one on an INT8_RW table
     - ``BAD_DESC``, no write
   * - ``grad_quant_empty``
     - gradient jobs of six segments under the zero policy on INT8_RW and
       INT4_RW tables of dimension 32 and on descriptors of FP32 dimension 12
       and format code 7, with segment 0 empty (row 84), every segment but
       0 empty, and every segment empty, SGD and Adagrad in turn, then a
       good job
     - ``BAD_DESC`` with bag 0 in the record and ``ERR_BAG`` and
       ``bags_done`` 1 on the quantized tables, no write to any row or
       state word, the good job bit for bit
   * - ``grad_shape_empty``
     - SGD jobs of 40 segments on FP32 rows of dimension 32 holding NaN
       payloads and other special values, segments 3 to 39 empty. The
       memory holds the offsets line that segment k needs, for k of 3, 20
       and 39, while the host commits dimension 16, BF16 or dimension 48
       over the same rows, and for k of 10 while it commits dimension 12.
     - segments before k bit for bit (canonical NaN after a zero
       gradient), the row of segment k unchanged under both descriptors,
       ``SHAPE_CHANGE`` (``BAD_DESC`` for dimension 12) with segment k in
       the record and ``ERR_BAG``
   * - ``grad_reset``
     - reset with 200 Adagrad segments in progress, then 40 more
     - every byte of the rows and state words old or new, the later updates
       bit for bit
   * - ``grad_sr``
     - 64 SGD steps of exactly 2^-12 on 16 BF16 rows of dimension 64 with
       elements in [1, 2), a sixteenth of an ulp each
     - every step bit for bit, at least half the elements moved, and the
       statistical bound below
   * - ``optim_rate``
     - Gradient jobs of 560 segments on distinct rows drawn uniformly from
       tables of 65,536 rows of dimension 128, in FP32 SGD, FP32 Adagrad,
       BF16 SGD and BF16 Adagrad, with one gradient entry per segment drawn
       from the gradient vectors of 64 forward bags, a read and write
       latency of 400 to 416 cycles and full write ready. Lookups of four
       bags of eight rows drawn uniformly from a BF16 table of 4,194,304
       rows of dimension 128, SUM in arrival order with BF16 vectors, run
       every 500 cycles on queues 1 and 2 in turn while the optimizer runs.
       Each gradient job draws its offset and index widths and the lookups
       use 32-bit ones. ``+OPTIM_WIDTHS=32`` or ``+OPTIM_WIDTHS=64`` sets the
       widths of every job instead. ``+OPTIM_LOAD=pending`` replaces the
       paced lookups with jobs of 16 bags of eight rows on queue 1, posted
       as others complete so that three are outstanding until each window
       closes.
     - Rows written back per cycle over a window of 320 rows after the
       first 80, from the table's write beats answered OKAY, at least
       0.0819, 0.0801, 0.0927 and 0.0918 (the rates of ``tb_mrb_optim`` less
       10%); every updated row and state word bit for bit; every lookup job
       posted beside the optimizer completes, with its vectors checked. The
       result line gives the widths and the load.
   * - ``lock_slots_optim``
     - As ``lock_slots``, with an SGD update of row 17 on queue 2 in place
       of the software lock. The memory holds the update's row read, so
       the optimizer keeps the row locked until the memory returns the read
       after queue 1's bound.
     - queue 1's job complete within 8,000 cycles of its doorbell, no vector
       or record of queue 0, no gradient record and no other read of row 17
       while the read is held, then every job completes

Updates of one row by two queues may be applied in either order, so
``grad_release_drain`` does not take the hot rows from the model's doorbell
order. The testbench records each hot row whenever its memory changes and
searches for an order of all the row's updates, each queue's in its own
order, that gives the values seen. Each value seen must be the model's
update of the value before it by the next update of some queue. An update
that leaves the row unchanged shows no value, which BF16 stochastic
rounding can do for a small step. A value that no update gives is accepted
only as a row written by more than one burst, so each of its 64-byte lines
must equal the row before or the next value. The state words come from the
model directly, because each job has its own state array. The bound of
200,000 cycles covers about 50 updates of every hot row one after another at
1 to 6 cycles of memory latency.

The kept-space bound of ``lock_grad_queues``, ``lock_grad_wide`` and
``grad_wide_narrow`` follows from the rule that a queue with no segment in
the optimizer sends a segment whenever it fits. The optimizer keeps a row
and the space of an FP32 segment of dimension 512 for such a queue, so in
the worst case its segments pass one at a time. Each segment then needs its
lock, its row and gradient reads, two writes and their B responses, about
ten dependent accesses of at most 6 cycles with the pipeline behind them.
The bound allows 3,000 cycles per job for the descriptor, offsets and
record, plus 500 cycles per segment of dimension 16 or per bag of a lookup
job and 1,000 cycles per segment of dimension 512, whose vectors take 32
beats each. ``grad_wide_narrow`` runs with reads of up to 1,032 cycles.
There a job waits for its descriptor, offsets and indices, and a lone
segment for its rows entry, its gradient vectors, its row and state reads
and the B responses of its writes, so the bound allows 6,000 cycles per job
and per segment. This gives 33,000 cycles for queue 3 and 41,000 cycles for
the two lookup jobs in ``lock_grad_queues``, 33,000 cycles for the wide job
in ``lock_grad_wide`` and 126,000 cycles for the wide job in
``grad_wide_narrow``, each counted from its doorbell.

The bound of ``grad_sr`` follows from the rounding rule. With r uniform over
16 bits, one rounding of x to BF16 has mean x and an error of less than one
ulp, so its standard deviation is at most ulp/2. The 64 steps of an element
add independent errors of zero mean, whose sum has a standard deviation of at
most 8 · ulp/2 = 2^-5. The mean over the 1,024 elements then has a standard
deviation of at most 2^-5/32 = 2^-10. The test requires the mean of the
difference between the BF16 result and the exact FP32 run to be within six of
these, 6 · 2^-10 (about 0.0059), while the drift itself is 2^-6. Round to
nearest even would leave every element unchanged.

Formal proofs
-------------

The proofs run SymbiYosys on the RTL as Yosys reads it through
``read_slang``, which defines ``SYNTHESIS`` and so leaves out the RTL's own
concurrent assertions. The exception is ``mrb_fifo``. Every proof also
defines ``FORMAL``, under which the two checks of ``mrb_fifo``,
``mrb_fifo_push_room`` and ``mrb_fifo_count_pointers``, are compiled as
single clocked expressions. The ``mrb_axim_write`` proof thus also proves
that its FIFOs whose producers do not wait (``u_id_recycle``,
``u_run_recycle``, ``u_w``) never receive a push while full, and the row lock
runs check the same of ``u_free`` and ``u_reentry`` of ``mrb_rowlock_hold``
to their depth. Each unit is instantiated by a harness in ``formal/`` at a
reduced configuration. Where a unit has a checker module
(``formal/mrb_*_props.sv``), the harness instantiates it next to the unit, so
the tracking of what the unit has handed out at its ports is written once and
the proof asserts the same concurrent assertions that the testbenches run.
Other shadows (slots, write IDs, runs, bags in flight) are kept in the
harness, and each property is stated against them as one clocked expression.
Inputs are free except for assumptions that state the unit's contract from
the microarchitecture manual. Reset is asserted in the first cycle only, so a
reset in mid-operation is not covered. A ``.sby`` file names only the files of
``formal/`` that it reads. The RTL is found by the library search of
``read_slang`` (``-y rtl``), which takes each module and package from the file
of its name, so a unit split into more files needs no change to the proof.

Four harnesses close by k-induction (smtbmc with yices). Each also asserts
invariants that tie its shadow to the unit's registers by hierarchical name
(every write ID in exactly one place, count entries equal to the bags on
them, a pending grant holding its slot), and these are proved along with the
properties. The arbiter is proved with abc pdr. Three runs are bounded from
reset: ``mrb_dedup`` (bitwuzla), whose follower lists are not tied to a
shadow, ``mrb_tblver_bounded`` (bitwuzla), which adds the properties of
the retire watermark to the ``mrb_tblver`` harness, and ``mrb_rowlock`` (abc bmc3).
A fourth, ``mrb_rowlock_release`` (abc bmc3), runs the lock harness at a
smaller size from a driven start and is described below. ``make formal`` runs
every proof in ``formal/sby/`` with a limit of 1,800 s, prints one line per proof (proved,
bounded depth N or failed) and exits non-zero on anything else, a time-out or
an undecided induction included. It then runs the planted faults described
below. The run times are given below the fault tables. ``make formal-deep``
runs the longer proofs in ``formal/sby/deep/`` the same way, with a limit of
3,600 s. CI does not run it.

The ``mrb_dedup`` checker follows one request per pipe, the token. A
request becomes the token when it is accepted with ``token_pick`` high while
the pipe has no token inside. The checker records the token's fields and
keeps the window entries as ``alloc`` and ``fill_done`` show them. The token
may stay inside while an entry of its key is live. Once no entry of its key
is live, it must leave within N + 6 cycles in which ``lookup_ready`` of its
pipe is high, where N is the number of requests its pipe held at that point.
The testbenches tie ``token_pick`` high, so the next request after the last
token has left is followed. The harness chooses a pipe, slot and sequence
number in the reset cycle and picks the one request that carries them, so
any request can be the token.

The ``mrb_rowlock`` checker follows the two lock clients at the ports. A
host lock is waiting from its ``lock_cmd`` transfer (``lock_cmd_full`` low)
until ``lock_ack``, and the row is then held until ``release_ack``. A lock
of a row the host already holds is a relock and holds nothing more. An
optimizer ticket is waiting from its lock on ``opt_lock`` until its
``opt_ack`` and holds the row until the ``opt_ack`` of its release. The
checker counts the requests handed out on ``checked`` and not yet
delivered, per ``epoch``, and records for each waiting lock whether each
epoch count has been zero since the lock was taken. It follows one request
per pipe as the ``mrb_dedup`` checker does, matching it on ``checked`` by
every field but ``epoch``, and takes a request as the token only with its
``token_pick`` high. The testbenches tie ``token_pick`` high, and the harness
chooses a pipe, slot and sequence number in the reset cycle as the
``mrb_dedup`` harness does, so no other request inside carries the token's
fields. A token that is not ``direct`` stays on record
after it is handed out, with its row and epoch, until the count of that
epoch is zero, so a lock of its row must not be acknowledged before then.
The checker records the locks of the token's row that block in the cycle
after the token is accepted, when it is compared, and the token must not
leave before the release acknowledge of each of them. A lock placed behind
another lock of its row blocks only once that lock has been freed, so a read
held by the first lock may pass when it re-enters, and the second lock then
waits for it to be delivered. The token's row is busy while a lock of it is
waiting, held or being released. Once it is not, the token must leave within
N + 8 cycles in which ``checked_ready`` of its pipe is high, where N is the
number of requests its pipe held at that point. A host command must be taken
within ``CommandBound`` cycles of ``lock_cmd_valid`` while no host command is
in progress, and an optimizer command within the same bound. The bound is
4,096 cycles in the testbenches, 6 in the proof from reset and 8 in the
release run, where a relock at the full host share of 1 waits for the lock
engine to empty before its lookup. There it was taken 6 cycles after
``lock_cmd_valid`` rose, a cycle later than a bound of 6 allows. The checker tracks as
many host rows as the host share of the lock table (32 in the testbenches),
and a new host grant must find one of them free. The checker reads the blocking
entries, their keys and the release done signal of the lock table by name,
and every other input is at the ports.

Every property that is stated at a unit's ports is also written as a
concurrent assertion in a checker module (``formal/mrb_qsched_props.sv``,
``formal/mrb_dedup_props.sv``, ``formal/mrb_tblver_props.sv``,
``formal/mrb_rowlock_props.sv``). ``dv/tb/mrb_binds.sv`` binds the checkers
to every instance of their unit in both top-level testbenches and in the unit
benches of ``mrb_qsched``, ``mrb_tblver`` and ``mrb_rowlock``. The checkers
track the unit at full size, and the ``mrb_tblver`` checker counts bags per
count entry from the snapshot and release ports. A checker also asserts the
contract that the proof assumes of the unit's neighbours where the ports
show it (one descriptor read per queue, a take only of an open read, a lock
command held until it is taken, a release only of a held ticket, a delivery
only of a request handed out, ``inval_done`` only for an invalidation
taken). The ``mrb_dedup``, ``mrb_qsched`` and ``mrb_rowlock`` harnesses
assume these contract terms from the checker instance.

.. list-table::
   :header-rows: 1
   :widths: 20 30 14 14 22

   * - Property
     - Checks
     - Configuration
     - Engine and result
     - Concurrent assertion
   * - ``slot_unique``, ``slot_in_range``
     - A slot is granted only when it is in range and every earlier grant of
       it has had its ``slot_free``.
     - ``mrb_qsched``, 3 queues, 2 slots per pipe
     - k-induction, depth 4, proved
     - ``mrb_qsched_slot_unique``, ``mrb_qsched_free_in_use``,
       ``mrb_qsched_slot_in_range``
   * - ``grant_offered``, ``grant_eligible``
     - A grant goes only to a queue that offers a bag, and in the cycle of
       the decision the queue was enabled, not paused, below its slot cap and
       allowed a slot.
     - as above
     - k-induction, depth 4, proved
     - ``mrb_qsched_grant_offered``, ``mrb_qsched_grant_eligible``,
       ``mrb_qsched_inflight_cap``
   * - ``strict_priority``, ``refill_first``
     - In the cycle of the decision no eligible queue of a higher level than
       the granted one held credit, and no higher level could be refilled.
     - as above
     - k-induction, depth 4, proved
     - ``mrb_qsched_strict_priority``
   * - ``slots_kept``, ``margin_match``
     - The free slots, counting a pending grant as taken, are never fewer
       than the queues with no bag in flight, and the scheduler's margin
       equals their difference. ``grant_eligible`` includes the slot rule.
     - as above
     - k-induction, depth 4, proved
     - ``mrb_qsched_slots_kept``, ``mrb_qsched_margin_count``,
       ``mrb_qsched_grant_spare``
   * - ``mrb_qsched_read_busy``, ``mrb_qsched_open_busy``
     - ``queue_busy`` is high in every cycle in which a descriptor request
       of the queue is at the port or its read is open. A read is open from
       the first cycle of its request on ``aux_req`` until its job is taken
       on ``job_take``.
     - as above
     - k-induction, depth 4, proved
     - ``mrb_qsched_read_busy``, ``mrb_qsched_open_busy``
   * - ``id_unique``, ``id_in_range``
     - AW never carries an ID whose B response is outstanding.
     - ``mrb_axim_write``, 4 write IDs, bursts of up to 4 beats, tags 0 to 3
     - k-induction, depth 3, proved
     - ``mrb_axim_write_b_known`` (B only for a busy ID),
       ``mrb_axim_write_id_free``
   * - ``done_once``
     - ``done`` is given only for an open run of that client and tag, so no
       run completes twice.
     - as above
     - k-induction, depth 3, proved
     - ``mrb_axim_write_b_outstanding``, ``mrb_axim_write_run_free``
   * - ``none_lost``
     - Four cycles after every beat has been sent and every burst answered,
       no run is open.
     - as above
     - k-induction, depth 3, proved
     - ``mrb_axim_write_none_lost``
   * - ``entry_exclusive``
     - A snapshot never hands out a count entry that holds a bag of another
       table or version.
     - ``mrb_tblver``, 2 tables, 1 slot per pipe, 4 count entries, 2 release
       lanes
     - k-induction, depth 8, proved
     - ``mrb_tblver_take_live``, ``mrb_tblver_alloc_empty``,
       ``mrb_tblver_current_live``
   * - ``release_live``
     - An entry that counts a bag in flight is never free or dead.
     - as above
     - k-induction, depth 8, proved
     - ``mrb_tblver_release_live``, ``mrb_tblver_no_underflow``
   * - ``commit_progress``
     - A commit is taken within 5 cycles of ``commit_valid``.
     - as above
     - k-induction, depth 8, proved
     - ``mrb_tblver_commit_bound`` (62 cycles)
   * - ``snap_one_version``
     - A snapshot carries the version of the table's last commit.
     - as above
     - k-induction, depth 8, proved
     - ``mrb_tblver_snap_acked``
   * - ``entry_of_landing``
     - A bag lands on the entry of the bags of its table and version already
       in flight, so with ``entry_exclusive`` every version has exactly one
       entry and a release reaches its own version's count. A check of two
       bags in flight would fail only a cycle after this one and was
       dropped.
     - as above
     - k-induction, depth 8, proved
     - ``mrb_tblver_entry_of_version``, ``mrb_tblver_entry_exclusive``,
       ``mrb_tblver_release_counted``
   * - ``snap_one_desc``
     - A snapshot carries the descriptor of the table's last commit,
       including a stage in the cycle of the commit.
     - as above
     - k-induction, depth 8, proved
     - none (the checker sees no staged descriptor)
   * - ``retire_zero``
     - ``info_retired`` of a table never passes the version of a bag in
       flight, so a version is reported retired only when no bag counts on
       it.
     - as above
     - bounded, depth 10
     - ``mrb_tblver_retire_zero``
   * - ``mrb_dedup_leave_once``, ``mrb_dedup_leave_intact``,
       ``mrb_dedup_no_phantom``, ``mrb_dedup_token_held``
     - The token leaves ``lookup`` once, with the fields it was accepted
       with. No request leaves that was not accepted.
     - ``mrb_dedup``, 2 window entries, 64 followers per pipe, keys of 2
       tables, 2 versions and 2 rows
     - bounded, depth 13
     - the same assertions
   * - ``mrb_dedup_follower_served``
     - The token leaves as a replay only after a fill of its key has ended
       while it was inside.
     - as above
     - bounded, depth 13
     - the same assertion
   * - ``mrb_dedup_leave_bound``
     - The token leaves within the bound above, so no request is lost, a
       follower does not outlive its leader's fill, and an ended entry
       takes no follower.
     - as above
     - bounded, depth 13
     - the same assertion
   * - ``mrb_rowlock_one_holder_host``, ``mrb_rowlock_one_holder_opt``
     - A lock is acknowledged only while no other lock of its row is held,
       so at most one lock per row key is held and the host and the
       optimizer never hold one row together. The host never holds more
       rows than its share.
     - ``mrb_rowlock``, 4 lock entries (a host share of 2 and 2 optimizer
       tickets), 2 slots and 4 hold entries per pipe, keys of table 0 and
       rows 0 and 1, and ``mrb_rowlock_release``, 2 lock entries (a host
       share of 1 and 1 ticket), row 0 only
     - bounded, depths 17 and 40
     - the same assertions
   * - ``mrb_rowlock_held_no_pass``
     - No request of a held row is handed out on ``checked``, except a
       ``direct`` one, from the lock acknowledge until the release
       acknowledge, that cycle excluded.
     - as above
     - bounded, depths 17 and 40
     - the same assertion
   * - ``mrb_rowlock_blocked_no_pass``
     - A token that is not ``direct`` and whose row has a blocking lock in
       the cycle after it is accepted is not handed out on ``checked``
       before the release acknowledge of that lock.
     - as above
     - bounded, depths 17 and 40
     - the same assertion
   * - ``mrb_rowlock_drained_host``, ``mrb_rowlock_drained_opt``
     - When a lock is acknowledged, the count of requests handed out and
       not yet delivered has been zero in both epochs since the lock was
       taken, so every request handed out before has delivered, and no
       followed request of its row is still in flight.
     - as above
     - bounded, depths 17 and 40
     - the same assertions
   * - ``mrb_rowlock_leave_bound``, ``mrb_rowlock_no_phantom``
     - The token leaves within the bound above once its row is no longer
       locked, so a held request re-enters and leaves after the release.
     - as above
     - bounded, depths 17 and 40
     - the same assertions
   * - ``mrb_rowlock_host_bound``, ``mrb_rowlock_opt_bound``
     - A lock command is taken within the command bound above.
     - as above
     - bounded, depths 17 and 40
     - the same assertions
   * - ``mrb_rowlock_host_ack_known``, ``mrb_rowlock_opt_ack_known``
     - An acknowledge answers a command in progress, of its own kind and
       ticket.
     - as above
     - bounded, depths 17 and 40
     - the same assertions
   * - ``wait_bound``, ``grant_onehot``, ``grant_requested``
     - A held request is granted before a fourth grant to another
       requester.
     - ``mrb_rr_arb``, width 4
     - abc pdr, proved
     - ``mrb_rr_arb_onehot``, ``mrb_rr_arb_grant_requested``
   * - ``credit_room``
     - A gradient header that the optimizer decides without skipping finds
       a ticket and its ring blocks free. The harness counts the optimizer's
       space in use and frees any ticket and one block of each ring per
       cycle, in any order, giving them back on ``credit`` as ``mrb_optim``
       does. The invariants ``tickets_kept``, ``grad_kept`` and ``row_kept``
       hold each ticket and block in exactly one place (free in
       ``mrb_out_credit``, sent, in use or on its way back), and
       ``fit_true`` holds a registered fit to the counters.
     - ``mrb_out_credit``, 4 queues, sizes of ``MrbLayoutCfg`` (2 tickets,
       8 gradient blocks, 4 row blocks per port)
     - k-induction, depth 4, proved
     - ``mrb_optim_credit_room``, ``mrb_out_credit_take_fit``,
       ``mrb_out_credit_bound``
   * - ``take_reserve``
     - A take of a queue with bags in the optimizer leaves more tickets
       free than there are idle queues and, while one is idle, the reserve
       free in the gradient ring and in the row ring of its port. The
       harness counts each queue's bags from the take to its ``grad_done``,
       and ``segments_match`` holds the unit's counts to it.
     - ``mrb_out_credit``, as above
     - k-induction, depth 4, proved
     - ``mrb_out_credit_take_reserve``, ``mrb_out_credit_done_sent``

The assumptions are as follows:

* ``mrb_qsched``: offers only on the three queues, frees only of granted
  slots with their own queue and on distinct lanes, a new descriptor request
  only a cycle after a pending job and with no read of the queue open, and
  descriptor takes only of open reads whose request has left the port. The
  queue configuration, offers and ``grant_ready`` are otherwise free in
  every cycle.
* ``mrb_axim_write``: runs and beats are held until taken, a run has 1 to 32
  beats at a 64-byte aligned address and a tag not open for its client, the
  client sends exactly the run's beats with ``last`` on the final one, and B
  names only an ID whose AW was taken. B may arrive before W. The burst
  buffer macro is a black box whose read data is free.
* ``mrb_tblver``: a commit is held with its table until taken, at most two
  bags are in flight, each release names a different bag in flight, and a
  bag sees at most two commits of its table, so that versions compared
  modulo 2^32 stay ordered.
* ``mrb_dedup``: requests carry keys of 2 tables, 2 versions and 2 rows,
  slots 0 and 1, sequence numbers 0 to 3 and no other payload, and the
  token's slot and sequence number are accepted once. ``alloc`` names only
  a free entry and ``fill_done`` only a live one, on distinct entries in one
  cycle. ``lookup_ready`` is free.
* ``mrb_rowlock``: requests carry only a key, a slot (0 or 1), a sequence
  number (0 to 3) and ``direct``, and are held until taken. Lock commands
  name rows 0 and 1 of table 0 and tickets 0 and 1, are held until taken, lock
  only an idle ticket and release only a held one. ``delivered`` names only
  an epoch with a request handed out and not yet delivered, and ``inval_done`` comes
  only for an invalidation taken. ``checked_ready`` and ``inval_ready`` are
  free. The four-read bound per slot that ``mrb_fetch`` keeps is not
  assumed. The token's slot and sequence number are accepted once.
* ``mrb_rowlock_release``: as ``mrb_rowlock``, with every lock and read of
  row 0. The harness first drives a host lock of the row until its
  acknowledge, then the token, a read of the row on pipe 0, until it is
  held, then the host's release until its acknowledge at step 26. Until
  then no other command or read is offered, ``checked_ready`` and
  ``inval_ready`` are high, nothing is delivered and ``inval_done`` follows
  each invalidation by a cycle. Every input is free from step 27.
* ``mrb_rr_arb``: a request is held until it is granted with ``advance``.
* ``mrb_out_credit``: the need and pipe at a queue's head change only in
  the cycle after ``head_moved``, each need is within the rings, and a take
  names a queue within the configuration whose fit is high and whose head
  moves. Headers are decided in the order they were taken, each at any time
  and skipped or not, and the space in use is freed in order at any time.
  A ``grad_done`` names a queue with a bag taken and not yet done, and a
  take comes only while fewer than the tickets plus four bags are in the
  optimizer, because a skipped header gives its ticket back before its
  ``grad_done`` and ``mrb_optim`` queues at most four of them.

A commit can wait up to four cycles for a count entry. When the committing
table's entry still counts bags and the only reusable entry has just died,
the commit waits for that entry to be unlinked and to reach the allocation
register. The proof found this, and the assertion that a commit is never
held back was removed for it.

Each proof was shown by hand to fail on a fault planted in a copy of the
RTL, before the ``mrb_dedup`` and ``mrb_qsched`` harnesses took their
properties from the checkers. The table gives the assertion that failed, as
a trace from a bounded run or as an undecided induction, under its name at
the time.

.. list-table::
   :header-rows: 1

   * - Fault
     - Failed assertion
   * - ``mrb_qsched`` keeps a taken slot in the free map
     - ``slot_unique`` (invariants removed), ``free_match``
   * - ``mrb_qsched`` ignores the slot cap
     - ``grant_eligible``
   * - ``mrb_qsched`` serves the lowest ready level
     - ``strict_priority``
   * - ``mrb_qsched`` never readies a level for a refill
     - ``refill_first``
   * - ``mrb_qsched`` leaves ``pending_last_q`` out of ``queue_busy``
     - ``idle_no_read``
   * - ``mrb_axim_write`` never pops the ID recycle FIFO
     - ``id_unique`` (invariants removed), ``id_one_place``
   * - ``mrb_axim_write`` finishes a run before its last burst
     - ``done_once`` (invariants removed), ``run_one_place``
   * - ``mrb_axim_write`` drops the ``done`` of a run answered with an error
     - ``none_lost`` (invariants removed), ``open_match``
   * - ``mrb_tblver`` decides a retag from the count of the previous cycle
     - ``entry_exclusive`` (invariants removed), ``bag_current``
   * - ``mrb_tblver`` never unlinks a dead entry
     - ``commit_progress``
   * - ``mrb_rr_arb`` keeps the granted requester in the mask
     - ``wait_bound``
   * - ``mrb_qsched`` leaves ``desc_open_q`` out of ``queue_busy``
     - ``idle_nothing_open`` (bounded run, depth 12)
   * - ``mrb_dedup`` lets a follower join an entry whose fill ends in the
       same cycle
     - ``mrb_dedup_leave_bound`` (planted fault f07 below)
   * - ``mrb_tblver`` snapshots the retire watermark as the version
     - ``snap_one_version`` (bounded run, depth 8, failed at step 4)
   * - ``mrb_tblver`` snapshots the head entry of the table's list instead of
       the current one
     - ``entry_exclusive`` (bounded run, depth 8, failed at step 4)

The faults in ``formal/faults.tsv`` are deliberate test bugs that ``make
formal`` runs after the proofs (``formal/faults.sh``). Each row names its
proof, a depth, an RTL file and the old and new text. The text is replaced,
exactly once, in a copy of ``rtl/`` and ``formal/`` under
``build/formal/faults/``, and the proof's ``.sby`` is run on the copy as a
bounded check at the row's depth with the proof's own engine, except that
a proof on abc runs on smtbmc with yices. Only smtbmc names the failed
assertion, and the abc trace of the row lock harness cannot be converted by
``yosys-witness``. A row may name a define for the proof's ``read_slang``
(the ``mrb_tblver`` faults turn off the harness invariants with
``TBLVER_PROPERTIES_ONLY``) and the assertion that must fail. A fault is
killed only when the run reports a failed assertion, and the named one where
the row gives it. A run that passes, times out (600 s, ``FAULT_TIMEOUT``), or stops
on a tool error fails the target, and so does old text that is not found
exactly once. ``PROOFS`` selects the faults of the named proofs as well.

.. list-table::
   :header-rows: 1
   :widths: 8 18 44 30

   * - Fault
     - Proof, depth
     - Planted bug
     - Failed assertion
   * - f01
     - ``mrb_dedup``, 12
     - ``lookup`` is loaded while ``lookup_ready`` is low, so a request
       is lost
     - ``mrb_dedup_leave_bound``, step 10
   * - f02
     - ``mrb_dedup``, 8
     - a passed request stays in the decision stage and passes again
     - ``mrb_dedup_leave_once`` or ``mrb_dedup_no_phantom``, step 6 (the
       solver picks the trace)
   * - f04
     - ``mrb_dedup``, 12
     - a window entry is never freed, so a request that arrives after the
       fill has ended follows it and outlives its leader
     - ``mrb_dedup_leave_bound``, step 10
   * - f05
     - ``mrb_dedup``, 8
     - a passed request leaves with the fields of the request behind it
     - ``mrb_dedup_leave_once``, step 6
   * - f06
     - ``mrb_dedup``, 10
     - a fill ended on lane 1 replays the followers of the entry named on
       lane 0
     - ``mrb_dedup_no_phantom``, step 6
   * - f07
     - ``mrb_dedup``, 13
     - a request joins an entry whose fill ends in the same cycle, misses
       the list that the fill releases and outlives its leader
     - ``mrb_dedup_leave_bound``, step 12
   * - f11
     - ``mrb_rowlock``, 17
     - a lock of a row that has an entry heads a new chain, so two locks
       of the row block and are granted
     - ``mrb_rowlock_one_holder_opt``, step 13
   * - f12
     - ``mrb_rowlock``, 17
     - the check never holds a request
     - ``mrb_rowlock_blocked_no_pass``, step 11 (a request of the row is
       handed out while the lock blocks)
   * - f13
     - ``mrb_rowlock``, 17
     - a lock is granted without waiting for the older epoch to drain
     - ``mrb_rowlock_drained_opt``, step 10
   * - f14
     - ``mrb_rowlock``, 17
     - a host lock is placed only on the host's turn
     - ``mrb_rowlock_host_bound``, step 8
   * - f15
     - ``mrb_rowlock``, 17
     - the check never moves a request into its output skid
     - ``mrb_rowlock_leave_bound``, step 12
   * - f16
     - ``mrb_rowlock``, 17
     - the epoch count leaves out pipe 1
     - ``mrb_rowlock_drained_opt``, step 11
   * - f17
     - ``mrb_rowlock``, 17
     - a host lock is granted without waiting for the older epoch to
       drain
     - ``mrb_rowlock_drained_host``, step 12
   * - f18
     - ``mrb_rowlock``, 17
     - a host lock of a row the optimizer holds is taken for a relock and
       acknowledged at once
     - ``mrb_rowlock_one_holder_host``, step 12 (the host is acknowledged
       while the optimizer holds the row)
   * - f19
     - ``mrb_rowlock``, 17
     - the compare stage keeps a request after it moves on, so the
       request passes twice
     - ``mrb_rowlock_no_phantom``, step 7
   * - f20
     - ``mrb_rowlock``, 17
     - the channel refuses every optimizer lock
     - ``mrb_rowlock_opt_bound``, step 8
   * - f21
     - ``mrb_rowlock``, 17
     - every optimizer grant names ticket 0
     - ``mrb_rowlock_opt_ack_known``, step 11
   * - f22
     - ``mrb_rowlock``, 17
     - an optimizer grant is acknowledged to the host
     - ``mrb_rowlock_host_ack_known``, step 11
   * - f23
     - ``mrb_rowlock``, 17
     - a grant clears the blocking bit of its entry in place of setting
       the acknowledged bit, so the row opens at its acknowledge
     - ``mrb_rowlock_held_no_pass``, step 12
   * - f24
     - ``mrb_rowlock_release``, 37
     - the released list of held reads is never walked, so a held read
       never re-enters after the release
     - ``mrb_rowlock_leave_bound``, step 36
   * - f25
     - ``mrb_rowlock_release``, 37
     - a read that re-enters the check takes the fields on the request port,
       so the held read is lost
     - ``mrb_rowlock_leave_bound``, step 36
   * - f26
     - ``mrb_axim_write``, 12
     - the burst buffer reads toward the W FIFO without counting the read
       in flight, so a beat is pushed into the full FIFO while ``w_ready``
       is low
     - ``mrb_fifo_push_room`` of ``u_w``, step 11
   * - f27
     - ``mrb_axim_write``, 7
     - a pop of ``mrb_fifo`` leaves its count as it was
     - ``mrb_fifo_count_pointers`` of ``u_aw``, step 6, with the harness
       invariants ``fifo_pointers`` and ``id_one_place``
   * - t01
     - ``mrb_tblver``, 6
     - a take in the cycle its table's commit fires reports the old
       version
     - ``snap_one_version``, step 4
   * - t02
     - ``mrb_tblver``, 6
     - a take in the firing cycle counts on the old version's entry
     - ``entry_exclusive``, step 4
   * - t03
     - ``mrb_tblver_bounded``, 6
     - a commit that leaves bags on the old version moves the watermark
       past it
     - ``retire_zero``, step 4
   * - t04
     - ``mrb_tblver``, 6
     - a take in the firing cycle gets the old descriptor from the RAM
     - ``snap_one_desc``, step 4
   * - t05
     - ``mrb_tblver``, 6
     - a take as its table commits without an allocation counts on a free
       entry
     - ``release_live``, step 5
   * - t06
     - ``mrb_tblver``, 6
     - a retag also moves its table to a free entry, so the bags of the
       new version count on two entries
     - ``entry_of_landing``, step 5
   * - q01
     - ``mrb_qsched``, 10
     - a queue with bags in flight takes a slot kept for a queue with none,
       so a queue that has none can find every slot held
     - ``grant_eligible``, step 7
   * - q02
     - ``mrb_qsched``, 10
     - a queue whose last two bags return on both lanes in one cycle counts
       as drained twice, so the margin falls short and slots kept for no
       queue are never granted
     - ``margin_match``, step 8
   * - c01
     - ``mrb_out_credit``, 8
     - the fit is held low only in the cycle after a take, so a second
       gradient bag is sent against space that the first has taken
     - ``fit_true``, step 5
   * - c02
     - ``mrb_out_credit``, 8
     - row ring space is always taken from port 0, so headers of port 1
       are sent beyond that port's row ring
     - ``row_kept``, step 5
   * - c03
     - ``mrb_out_credit``, 8
     - a queue with bags in the optimizer is sent against the whole free
       space, so the space kept for idle queues is taken
     - ``take_reserve``, step 6
   * - c04
     - ``mrb_out_credit``, 16
     - the fit of a busy queue is held low only in the cycle of the done
       that empties another queue, so a select two cycles after that done
       sees an idle count that misses the emptied queue
     - ``take_reserve``, step 14
   * - c05
     - ``mrb_out_credit``, 16
     - the fit of a busy queue is not held low in the cycle of the done
       that empties another queue, so a select in the cycle after that done
       sees an idle count that misses the emptied queue
     - ``take_reserve``, step 14

The retire watermark of ``mrb_tblver`` is bounded at depth 10 from reset,
which covers a version retired after its last release but not a long
history. An abc pdr run of ``mrb_tblver_bounded`` proved the count and entry
invariants in 12 min but not ``retire_zero``. The harness holds a further set
of invariants under ``TBLVER_RETIRE``. It mirrors each entry's version from
the commits that write the version store, and asserts that an entry not yet
written is the head of its table, that the links run both ways between live
entries of one table with the older entry first, that the head is the oldest
live entry, that an entry with bags is at most three commits old and any
live entry at most seven, that the watermark is the head's version outside a
refresh, and that a bag's version is its entry's. An induction at depth 4 of
an earlier set failed from a state in which an unwritten entry stood behind
an older head, so that a refresh read a version never written, and the
invariant on unwritten entries was added for it. ``make formal-deep`` runs
these invariants with ``retire_zero`` as ``mrb_tblver_retire`` (k-induction,
depth 8). Its base case passed in 25 s, and its induction step was
undecided when it was stopped after 10 min. No run to the target's limit of
3,600 s has been made, so retire-at-zero stays bounded.

Every ``mrb_dedup`` property is bounded at
depth 13, the depth at which fault f07 fails, because its follower is
stranded at step 4 and the leave bound runs out at step 12. Depth 13 takes
about 2 min (table below). ``make formal-deep`` runs the same harness to
depth 14 (``mrb_dedup_deep``), which took 5.5 min in one run, of which step
13 took 3.4 min. Step 14 was undecided after 11 min of bitwuzla time.

A k-induction run of ``mrb_dedup`` at depth 6 fails in its induction step on
``mrb_dedup_leave_once``. Its first state cannot be reached from reset: the
token of pipe 1 is inside while the record of the last token to leave
already holds the token's slot and sequence number, and 127 of the 128
follower entries of the two pipes are marked in use although no window entry
or replay chain holds a list. Tying the token to the record of its identity
is not enough on its own, because a replay reads whatever entry its chain
points to, in use or not. Closing the induction needs invariants that each entry in use lies on exactly one list (a window
entry's or the replay chain), that every list runs from its head to its tail
through entries in use without a cycle, and that the token is in exactly one
stage or list entry. With 64 entries per pipe and lists that are joined when
two fills end together, these need a ghost list and position for every
entry, and they were not written.

The ``mrb_rowlock`` proof runs on four lock entries. The host share is the
``HostLocks`` parameter of ``mrb_rowlock`` (32 in the product), and the
harness sets it to 2. The harness names rows 0 and 1 only, so a lock is
never refused at the full share (``lock_cmd_full``), and a relock at the
full share needs two host grants, which come later than the first host grant
at step 13. The hold pool of four reads per pipe is below the sizing rule
for two slots. The rule serves ``mrb_fetch``, and the check itself takes a
read only with a claim on the pool, so the pool cannot overflow. A pool this
small keeps its free entries in flops, so the RAM free list of the full size
and its three-cycle return are not in the proof. They are run in
``tb_mrb_rowlock`` and every top-level test. Cover runs
of the harness on four lock entries (not part of ``make formal``) reached an
optimizer lock acknowledged after a delivery at step 11, a host lock
acknowledged after a delivery at step 13 and an optimizer release
acknowledge at step 16, and no host release acknowledge by step 20. Within
depth 17 the proof therefore checks the first acknowledges, the exclusion
and drain at them, the hold of requests after them and the first optimizer
release acknowledge at its last step, but nothing after a release. Every
planted fault of the lock table fails by step 13. Past step 13 each step of
abc bmc3 costs about three times the one before (at a load of about 10, step
15 took 28 s and step 16 took 79 s). An abc pdr run of the lock harness
proved 4 of its 18 assertions in 15 min and was stopped.

The release and re-entry path is checked by ``mrb_rowlock_release``, the
same harness compiled with ``ROWLOCK_RELEASE_RUN``. It has two lock entries,
a host share of 1 and one optimizer ticket, and every lock and read is of
row 0. From reset at this size a cover run reached a second grant of the
row at step 19, the re-entry of a held read at step 20 and a host release
acknowledge at step 21, but a bounded run from reset took 30 s for step 18
and each further step about twice the one before. The release run therefore
starts from the driven sequence given in the assumptions, which reaches the
release acknowledge at step 26, and leaves every input free from step 27 to
its depth of 40. In that window the held read passes the check again at
step 30 and leaves at step 31, and a second lock of the row, from either
client, is granted at step 35. The run checks every property of the
checker, so a held read re-enters and leaves within the leave bound after
the release, and a second grant of the row comes only after the first lock
is released and with the drain. It covers only the states reached from that
one start in 13 free cycles, with one held read on pipe 0, and no release of
an optimizer lock with reads held. Faults f24 and f25 stop a held read from
re-entering and are found at step 36 by the leave bound.

The figures below come from one run of ``make formal JOBS=2`` on a shared
machine whose load stood between 12 and 14 on 8 cores, so they are upper
figures. The run took 8.3 min of wall time, and an earlier run of the same
proofs took 7.0 min.

.. list-table::
   :header-rows: 1

   * - Proof or faults
     - Mode
     - Wall time
   * - ``mrb_axim_write``
     - k-induction, depth 3
     - 22 s
   * - ``mrb_qsched``
     - k-induction, depth 4
     - 2 s
   * - ``mrb_rr_arb``
     - abc pdr
     - below 1 s
   * - ``mrb_out_credit``
     - k-induction, depth 4
     - 2 s, from a later run of this proof and its faults alone
   * - ``mrb_tblver``
     - k-induction, depth 8
     - 35 s
   * - ``mrb_tblver_bounded``
     - bounded, depth 10
     - 19 s
   * - ``mrb_dedup``
     - bounded, depth 13
     - 121 s
   * - ``mrb_rowlock``
     - bounded, depth 17
     - 137 s, and 631 s in a later run of this proof alone on an idle
       machine
   * - ``mrb_rowlock_release``
     - bounded, depth 40
     - 91 s
   * - faults of ``mrb_dedup`` (6)
     - bounded, depths 8 to 13
     - 233 s summed over the runs, of which f07 took 120 s
   * - faults of ``mrb_rowlock`` (13)
     - bounded, depth 17
     - 242 s summed over the runs, 4 to 60 s each
   * - faults of ``mrb_rowlock_release`` (2)
     - bounded, depth 37
     - 45 s summed over the runs
   * - faults of ``mrb_tblver`` (6)
     - bounded, depth 6
     - 6 s summed over the runs

Each proof and each fault run uses one solver process, and a run of
``mrb_tblver_bounded`` has taken up to 33 min at a load of 78.
