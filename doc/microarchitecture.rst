Microarchitecture
=================

Mareeba-EMB is built from eleven units on one clock. Every unit takes the
configuration struct ``mrb_cfg_t`` as its parameter ``Cfg`` and the types of
its outer ports as type parameters. The shared types are in ``mrb_pkg``. This
manual describes the interfaces between the units as ``mrb_core`` wires them.
The behaviour seen at the block's ports is in the interface specification.

``mrb_core`` holds every unit and has a parameter ``Train``. ``mrb_infer``
instantiates it with ``Train`` clear and passes on only the AR and R channels
of its memory ports. ``mrb_train`` instantiates it with ``Train`` set and
``MrbTrainCfg``, has no stream, and passes on all five channels. The units
that only the training variant uses (``mrb_optim`` and its sub-units) are
built under ``Train``, and ``mrb_tblver`` then has a third count release lane
for the optimizer.

Conventions
-----------

A channel with ``valid`` and ``ready`` transfers when both are high. A source
never lowers ``valid`` or changes the payload before the transfer, and
``valid`` never depends on ``ready`` in the same cycle. A channel without
``ready`` is a pulse that the sink must always accept. Channels that carry one
lane per pipe are packed arrays indexed by pipe. Pipe ``p`` owns port ``p``.

Round-robin choices use ``mrb_rr_arb``, which grants the lowest request at or
above its mask and otherwise the lowest request. Its grant is stable until
``advance``. A cycle without ``advance`` moves the mask up to the granted
request, so a request that arrives later never takes the grant while the
granted request stays high, and a granted request that falls passes the grant
to the next request in round-robin order. An ``advance`` moves the mask above
the grant. Assertion ``mrb_rr_arb_grant_stable`` checks the hold, and the
``mrb_rr_arb`` proof shows it with a bound on the grants that a held request
can wait for. Lowest-set-bit picks use ``mrb_prio_enc``.

Queues use ``mrb_fifo``, or ``mrb_pool_in_fifo`` where the entries sit in a
RAM. Many producers push without looking at ``push_ready``, because a credit
or a count of free entries given in this manual guarantees the room. Each
such instance sets the parameter ``PushNeverWaits``, and its assertion
``mrb_fifo_push_room`` (``mrb_pool_in_fifo_push_room``) fails on any push
offered to a full FIFO, so an error in the sizing is caught where the entry
would be lost.

Reset is the synchronized ``rst_n`` of the top level. Every control register
is reset. Storage arrays are not, and nothing reads them before a write.

Unit map
--------

.. code-block:: text

   APB ─ mrb_regs ─┬─ mrb_qsched ─ mrb_fetch ─┬─ mrb_rowlock ─ mrb_dedup ─ mrb_cache ─┐
                   │                          │                                      │
                   └─ mrb_tblver ─────────────┘        mrb_axim (x2) ◄── misses ─────┘
                                                          │ beats        │ fills
                                          mrb_pool (x2) ◄─┴──────────────┴─ hits
                                            │  ▲
                                     mrb_dequant (x2)
                                            │
                                          mrb_out ─ AXI4-Stream

Queues and dispatch
-------------------

``mrb_regs`` drives ``queue_cfg`` and ``queue_producer`` (the last doorbell
value) for every queue. ``mrb_qsched`` keeps the consumer index, the count of
descriptors read, and returns it on ``queue_consumer``. In ``mrb_train``,
``mrb_regs`` also keeps ``CPL_PRODUCER`` (incremented with ``job_done``) and
``CPL_CONSUMER`` per queue, and raises ``queue_intake_hold[q]`` while
``queue_consumer[q] - CPL_CONSUMER`` (modulo 2^16) is at least
``2^ring_log2``. The consumer arrives too late in the cycle for that
subtraction, so the hold is registered for the consumer of the previous cycle
and for that value plus one, against the ``CPL_CONSUMER`` and ring size of the
current cycle, and the consumer at the port selects between the two. The hold
is exact while the consumer stays or advances by one per cycle, as
``mrb_qsched`` drives it, and is high for one cycle after any other change of
the consumer. In ``mrb_infer`` the hold is always low. The per-queue
registers, completion counts, first errors, idle bits and the intake hold are
kept in ``mrb_regs_queue``, which ``mrb_regs`` instantiates beside its APB
decode, lock command path and table registers.

The per-queue state of ``mrb_regs``, ``mrb_regs_queue`` and ``mrb_qsched`` is
built for ``Cfg.num_queues`` queues, and the free slot maps of ``mrb_qsched``
for ``Cfg.slots_per_pipe`` slots per pipe. The per-queue ports keep the 16
entries of ``MaxQueues`` and the queue and slot numbers keep their full
widths. With fewer queues the outputs of the others are driven to zero and
their inputs are ignored. A queue whose cap field is 0 is capped at
``Cfg.queue_slot_cap`` bags (128 in the shipped configurations).

``job_pending[q]`` is registered. It is high while queue ``q`` is enabled,
``queue_intake_hold[q]`` is low and the producer differs from the consumer,
where the consumer already counts a ``job_take`` of the same cycle, so the
queue just taken never shows a stale pending job. ``mrb_fetch`` reads the descriptor at
``ring_base + (consumer mod 2^ring_log2) * 128`` and pulses ``job_take`` with
the queue once both beats have arrived, which advances the consumer. Pause
does not stop descriptor reads.

Queue ``q`` reads its descriptors on port ``q mod 2``. Each port picks the
queue of its next read round robin a cycle ahead and registers the queue and
the read address. The registered pick is offered to the port only while that
queue still wants a read (``job_pending`` high, no read open), so the
``job_pending`` check stays in the cycle that the port takes the request. A
pick that is no longer wanted is dropped and a new one is made in the same
cycle, and a port can take one descriptor read per cycle.

Each queue holds one taken descriptor ahead of its running job. The read is
issued as soon as the previous descriptor of the queue has been taken, so it
overlaps the dispatch of the running job. The descriptor beats are kept in a
RAM per port, and the taken descriptor is loaded into the queue two cycles
after the running job's ``job_end`` has been accepted. A queue therefore has
at most two jobs taken and not ended, and ``job_take`` of a job can come
before ``job_end`` of the job before it. A stream of one-bag jobs on one
queue then costs the offset and index reads of each job, about two memory
latencies, instead of three.

``offer_valid[q]`` says that queue ``q`` has its next bag formed (offsets
read, row count known). It stays high until that bag is granted or the job stops. ``offer[q]``
carries the bag's row count, which deficit round robin charges. ``mrb_qsched``
grants at most one bag per cycle, with the queue, the pipe and a free slot of
that pipe, only to a queue whose ``offer_valid`` is high in that cycle and
that is not paused, is below its slot cap and is allowed a slot. The pipe is
the one with more free slots, alternating on a tie. The slot leaves the free
list at the decision, so a grant held by ``grant_ready`` low already counts
as taken, and ``slot_free`` or a withdrawal returns it.

A bag whose row read is held by a lock keeps its slot while it is parked
(``parked_q`` in ``mrb_fetch_slots``), and the slots of a queue return in
dispatch order. To keep a parked queue from holding every slot,
``mrb_qsched`` keeps one slot for each of the ``Cfg.num_queues`` queues that
has no bag in flight, enabled or not. ``margin_q`` holds the free slots of
both pipes less the number of such queues (``TotalSlots - num_queues`` after
reset). A queue with no bag in flight (``idle``) may take any free slot, which
leaves the margin unchanged. A queue with bags in flight is allowed a slot
(``permit``) only while ``margin_q`` is nonzero, and its grant lowers the
margin by one. Each returned slot raises it by one and each queue whose
in-flight count reaches zero lowers it by one. Up to three queues drain in a
cycle, one per free lane and one by a withdrawal, so each lane looks up
whether its own queue drains (``drained``) and a queue freed on both lanes
counts once. A queue granted in the cycle it drains stays in flight. The
margin is a register, so the grant path sees a zero test and a two-way
select per queue and no count. A withdrawal returns its slot to the margin
one cycle late, which only delays a grant. An elaboration check requires
``Cfg.num_queues`` to be at most the slots of both pipes, and
``mrb_qsched_margin_count`` and ``mrb_qsched_slots_kept`` check that the
free slots never fall below the queues with none in flight.

The offers come from the bag former, ``mrb_fetch_bags``. It reads each
running queue's offsets, and for a gradient job its segment rows, into two
64-byte lines per queue and stream, and works on one offset of a queue at a
time. A queue is picked round robin from registered ready flags, which are
computed for the next cycle from the events that change them: a job start, a
returning offset or row beat, the end of a forming, a take and a stop. The
picked queue and its line selects are registered, and the line is read in the
cycle after the pick, so the arbiter's grant does not drive the read address
and enable pins of both ports' buffers. The stage after the read selects the
offset word and the segment row, the next subtracts the bag's start offset and
checks the range, and the last forms the index, weight and state addresses,
writes the offer and frees a line whose last word has been used. A queue is
busy from its pick to that last stage, so a queue forms at most one bag in
five cycles, and its next pick comes no earlier than the cycle after its offer
is taken. The per-queue state of ``mrb_fetch_bags`` and
``mrb_fetch_desc`` is sized by ``Cfg.num_queues``.

The offset and row line reads of queue ``q`` go out on port ``q mod 2``. On
each port a round robin over the offset and row streams of its queues picks a
stream whose next line is empty, and its address and tag
are registered, so ``req`` leaves from registers. The registered request is
held until it is taken, and a new pick is loaded in the cycle of the take. The
stream of the waiting request is left out of the pick, because it still asks
for its line until the take marks the line pending.

``stopped`` is registered where it enters the former, so a stop takes effect
there one cycle after ``mrb_fetch_job`` raises it. In that cycle a pick or an
offset read of the queue can still start, and a forming in its last stage can
still write an offer, which the stop clears in the next cycle and which is
never offered because ``offer_valid`` already sees the stop. ``bags_busy`` is
therefore also high while the queue's ready flag or one of its read requests
is set, so the job does not end until they have drained.

Each level is ready (``level_ready``) when one of its eligible queues holds
credit (``level_credit``) or when it can be refilled now, and the highest
ready level is served. Within it, queues in credit are served round robin and
each grant charges the bag's rows (one for an empty bag). ``mrb_fetch``
saturates the row count of ``offer`` at 131,071, so a longer gradient segment
is charged 131,071. Only enabled and unpaused queues
are members of a level (``level_member``). A queue blocks the refill of its
level (``blocking``) when it is a member, has work left (``backlog``: an
offer, a pending job or bags in flight), holds credit and is below its cap. A
paused queue therefore neither blocks nor is refilled and keeps its credit,
and a queue at its cap is refilled but does not block. A level with an eligible
queue but none in credit is refilled at once if none of its queues blocks.
Otherwise it is stalled (``level_stalled``), is not ready, and its own
``wait_q`` counts cycles up to 64. From then on the level is ready whenever
it has an eligible queue, and it is refilled at the next such decision.
Levels below a stalled level are served meanwhile. The count is cleared when
the level stops stalling or is refilled.
It runs in cycles rather than decisions, because a lower-level grant held by
``grant_ready`` low would otherwise stretch the wait. A level stalls when one
of its queues is ``waiting`` (``eligible`` without the slot tests), none of
its eligible queues holds credit, and one of its queues blocks. The count
therefore also runs while every slot is in use. Otherwise the levels below,
served during the wait, would take each freed slot, the level would be
eligible for single cycles only, and the count would restart at each of
them. A queue in credit that waits without ``permit`` does not stop the
count, because an idle queue of its level out of credit would otherwise wait
for a refill that never comes.

A refill writes the smaller of credit plus ``weight * 32`` and the limit,
which is twice the quantum for a queue with work left and one quantum for a
queue without work. It starts from ``restored``, the credit with the charge
of a grant withdrawn in the same cycle, so the limit applies after the charge
is returned. A withdrawal can meet no other refill, because a grant held by
``grant_ready`` low stops every decision until it is taken or withdrawn. A
queue keeps its credit when its work runs out, because its offer can be
missing for a whole offsets read while none of its bags is in flight. A grant
withdrawn because its job stopped returns its slot and its charge.

``mrb_qsched`` also drives ``queue_busy[q]`` for the idle bit of
``STATUS``. It watches ``aux_req`` for descriptor tags and keeps
``desc_open_q[q]`` from the first cycle that a descriptor request of queue
``q`` is valid at the port until its ``job_take``. The fetch unit registers
a request once between its ``job_pending`` check and the port, so a read can
appear a cycle after ``job_pending`` has fallen. ``pending_last_q`` covers
that cycle, and ``queue_busy`` is the OR of ``pending_q``,
``pending_last_q``, ``desc_open_q`` and a nonzero ``inflight_q``, all of
them registers. ``mrb_regs`` registers the idle bit from ``queue_busy``, the
enable bit and ``queue_consumer == CPL_COUNT[15:0]``. Assertion
``mrb_qsched_desc_pending`` checks the one-cycle spacing at the top level,
and ``mrb_qsched_desc_take`` checks that every take has an open read.

In the cycle that ``mrb_fetch`` accepts a grant it drives ``snap_table`` and
pulses ``snap_take``, which increments the count entry of the table's version.
``snap`` arrives from the registers of ``mrb_tblver`` in the next cycle, and
for a lookup bag ``mrb_fetch`` then pulses ``bag_valid`` with the full bag
context. A gradient bag header that is ready in that cycle waits for the next
one. A gradient bag follows later, as described under Gradient bags. ``mrb_pool`` of ``bag.pipe``
and ``mrb_out`` both take the bag, and no row of a bag is issued or retired
before its ``bag_valid``. ``bag.table_id`` is the job's table. In
``mrb_train`` the ``target_addr`` of lookup bag b is ``output + b * S`` with S
taken from the dimension of the job's first bag, so the bags after a shape
change keep the job's spacing.

The bag leaves from registers loaded at the grant. In the grant cycle
``mrb_fetch_job`` decodes ``grant.queue_id`` to one-hot and selects the
job fields, the output spacing and the offer of the granted queue with an
AND-OR per field into the check stage registers (``d1_fields_q``), so the
queue number of the grant drives only ``snap_table``, ``take_queue``, the
decoder and the grant register.
The check stage registers load in every cycle and are read only while
``d1_valid_q`` is high, which keeps ``grant_fire`` (``snap_take``) off their
enables. The fields cannot change between the grant and the check, because a
queue in ``JobRun`` loads no job and a grant of a queue is never taken in
the cycle after another grant of it was taken. Assertion
``mrb_fetch_job_fields_held`` checks this. ``mrb_qsched`` keeps a one-hot
copy of the queue number in its grant register for its own withdrawal,
refund and drain terms, so that number drives the fetch unit alone. The
pipe and slot of the grant still feed the scheduler's withdrawal terms.

The snapshot is checked in the cycle that ``bag_valid`` leaves. A bag whose
descriptor is not valid, a bag on a new dimension after a commit (or on a new
format, for a gradient segment) and a gradient segment whose row is out of
range under the abort policy are poisoned there, and ``bag.poisoned`` is set. A bag on a descriptor that is not
valid (and the first segment of a gradient job on an INT8_RW or INT4_RW
table) carries dimension 8 and format FP32 in its bag context and slot state,
so the pipe, ``mrb_out`` and the write path all size it as one beat, whatever
the descriptor holds. The job then stops at that bag.

The descriptor check itself (format, dimension, and stride against the row
size) is not made on ``snap``. ``mrb_fetch_job`` takes its result from
``snap_usable``, which ``mrb_tblver`` returns beside the snapshot, so the
check is kept off the path from ``snap`` to the bag and the stop registers.
Assertion ``mrb_fetch_job_snap_usable`` compares the bit with the check of
``snap.desc`` for every bag.

``job_end`` follows the last ``bag_valid`` of a job and precedes the first bag
of the next job of the same queue. It carries the number of bags dispatched
and any error found by ``mrb_fetch`` with the lowest bag it concerns. A job
rejected before dispatch sends ``job_end`` with no bags.

``mrb_fetch`` has one ``job_end`` register for all queues, and ``mrb_out``
keeps one job end per queue. ``mrb_out`` holds a job end until the job's
record has been selected for the stream (``mrb_infer``) or written
(``mrb_train``), and ``job_end_room[q]`` is low while it holds one of queue
``q``. The register is loaded round robin from the queues whose job has
ended and whose ``job_end_room`` bit was high in the cycle before, because
``mrb_fetch`` registers ``job_end_room`` to keep ``mrb_out`` out of its pick
path. A bit falls only when ``mrb_out`` takes a job end of its queue, which
leaves that queue idle in ``mrb_fetch``, so ``job_end_ready`` is always high
while ``job_end_valid`` is. A job end that must wait, for example behind
a bag parked on a locked row, therefore waits in its own queue, and the job
ends of the other queues pass it. The queue loads no further job until its
``job_end`` has been taken.

The per-queue job state of ``mrb_fetch_job`` is sized by ``Cfg.num_queues``.
Its ports keep ``MaxQueues`` lanes, and a lane at or above ``Cfg.num_queues``
never loads a job and never offers a bag.

Gradient bags
-------------

A gradient job (``mrb_train`` only) is formed like a lookup job, with the
segment's row read from the ``rows`` array alongside its offsets, one word of
the index width per segment. The bag context of a gradient bag has ``fmt``
FP32, the format of its entries, and names the format of the table's rows
(FP32, BF16 or FP16) in ``out_fmt``. The entries of a segment are the bag's rows.
Each is issued as a row request with ``direct`` set, at
``grads + index * S`` (S is 4 dim rounded up to 64 bytes, and the low 32 bits
of the index are used), with format FP32, the table's dimension and the
entry's weight. Entries are not range checked. The bag is deterministic
WSUM in the window accounting.

One cycle after the grant the segment's row is checked against ``snap``. The
first segment must see a usable FP32, BF16 or FP16 descriptor, and later
segments the dimension and format of the first. A row that is negative, past
32 bits or not below the snapshot's row count sets ``grad_skip``, and the
bag's entries then retire as one skip run without being read. Under the abort
policy the bag is also poisoned and the job stops with ``INDEX_RANGE``.

The bag context of a gradient bag leaves through the row address stage of its
pipe, which forms ``base + row * stride`` of the snapshot in the cycle that
the slot unit leaves free for it. ``bag_valid`` therefore follows the grant
by at least six cycles. While a gradient bag waits for ``bag_valid``,
``grant_ready`` is low, and its queue offers no further bag until it has
left, so the bags of one queue leave in bag order. ``job_end`` waits for
every ``bag_valid`` of its job.

Segment entry counts are 36 bits wide in ``bag.rows``, in the slot state and
in ``retire.count``, and a segment of up to 2^36 - 1 entries is dispatched as
one bag. The sequence number ``seq`` of a row is its position modulo 2^16.
Every unit that orders rows by ``seq`` compares modulo 2^16, which is exact
because the reorder window holds at most 64 rows of a bag and the head row is
the only other row of it in flight. The count that ``mrb_pool`` reports in
``bag_done`` keeps 17 bits, because only MEAN reads it. A lookup bag of more
than 65,535 indices still ends its job with ``BAD_OFFSETS``. An error response
on the ``rows`` array ends the job with ``OFFSET_READ`` at the segment whose
row it held.

Version snapshots
-----------------

``snap`` leaves ``mrb_tblver`` from registers. It shows the table that
``snap_table`` named in the cycle before, with the version, count entry and
active descriptor as they stand after that cycle's commit. ``snap_take`` in
that cycle increments the entry that ``snap`` then shows. A take in the cycle
in which its table's commit fires therefore counts on the new version. The old
version's entry never sees a take in the firing cycle, so a commit that
retags an old entry without bags never retires a version that a bag is being
dispatched on. The RAM returns the old descriptor when it is read in the cycle
of its write, so the new descriptor of such a snapshot comes from a register
beside it. ``commit_ack`` is pulsed in the cycle after the commit fires, with
the table and new version.

``snap_usable`` leaves from a register with ``snap`` and is the descriptor
check of ``snap.desc``. The check is made on the descriptor as it is
committed, including a descriptor staged in the cycle of its commit, and its
result is kept in a bit per table beside the descriptor RAMs. A snapshot taken
as its table commits gets the new result, and a table never committed reads
as not usable.

``commit_ready`` is a register. It is set in the cycle after a commit is
presented, once a count entry is free in ``alloc_idx_q`` or the old version
has no bags left. A commit therefore fires at the earliest one cycle after it
is presented and is acknowledged a cycle later.

``count_release`` decrements an entry. A superseded entry at zero is freed.
``mark_table``/``mark_version`` give the cache the retire watermark of a table
(combinational). Lines whose version is below it are invalid.

A commit whose old version still has bags takes a new count entry from
``alloc_idx_q``. The next free entry is searched a cycle ahead, once over the
free entries and once over the free entries less the one in ``alloc_idx_q``,
and the commit of the current cycle only selects between the two results. The
commit decision, which depends on the releases of the same cycle, never
reaches the search.

The 64 active descriptors (6,976 bits) are kept in two 1R1W RAM copies, one
read by the snapshot and one by ``mrb_regs``, both written by every commit.
The wrapper maps each 64 x 109-bit copy onto two ``fakeregfile_64x64``
macros. A flag per table marks a descriptor written since reset, and a table
without one reads as zero, because the RAMs are not reset. ``info_desc``
shows the table that ``info_table`` named in the cycle before, while
``info_version`` and ``info_retired`` follow ``info_table`` in the same cycle.
``mrb_regs`` therefore drives ``info_table`` from the address in the setup
phase of a transfer and from its register after it, so a table read still
completes with one wait state. The version, count entry and watermark reads
are one-hot AND-OR selects over the tables, which keeps the fanout of each
table number bit to one decoder.

``mrb_tblver`` holds every register of the unit. The table selects are in
``mrb_tblver_select``, and the count updates of a cycle with the searches for
a free and a dead entry are in ``mrb_tblver_entries``. Both are combinational
over registered state.

Row requests
------------

``mrb_fetch`` issues one ``row_req_t`` per cycle per pipe for every index in
range and every gradient entry. Rows under the zero or skip policy, and the
remaining rows of a poisoned bag, never issue. They are reported on
``retire`` instead, as a run of ``count`` rows starting at ``seq``. A request
carries the bag's slot, its position ``seq`` in the bag, the table, version
and row, the row's byte address, format, dimension, number of data beats and
weight. In a deterministic bag only the row at the bag's last ``head`` may
issue without window space, and ``reserved`` is set on every other row.

``mrb_rowlock`` passes each request to ``checked`` with ``epoch`` set, or
parks it in its hold queue when the row is locked. It pulses ``park`` with the
slot when the first read of a slot is held and ``unpark`` when the last held
read of that slot re-enters, and ``hold_event`` for every held read.
``mrb_fetch`` picks no row of a parked slot between the two, and rows of the
slot that it picked before the ``park`` pulse still issue.

``delivered`` is pulsed by ``mrb_pool`` with the request's epoch when the last
beat of a request is accepted at the pipe input. The lock acknowledge waits
until every request of the older epoch has been delivered. On release,
``mrb_rowlock`` sends ``inval`` and waits for ``inval_done`` before it frees
the held requests and pulses ``release_ack``.

Index buffer
------------

Each pipe reads the index and weight arrays of its bags as single 64-byte
beats into two chunk pools of ``Cfg.index_chunks / 2`` chunks, one for index
words and one for weights. A round-robin arbiter over both pools chooses one
read per cycle, and the choice is held for a cycle in a select register. As a
read leaves that register, its slot takes a chunk from the pool's free list,
its address and beat count step, and the read is loaded into the register that
drives ``req``. The read's tag names the pool and the chunk. One skid entry
sits behind ``req``, so the select register never waits on ``req_take`` and
``req`` is driven straight from a register. A slot in the select register is
left out of arbitration until its counts have moved, so a slot can issue a
read every other cycle while the pipe issues one per cycle. A poisoned bag is
not retired while one of its reads is in the select register. The chunks of a
slot are linked in issue order, so rows are picked in index order
while reads return in any order. A chunk goes back to the free list when the
pick leaves it or takes the bag's last row. A poisoned bag returns all its
chunks with the run that retires its remaining rows, after its reads in
flight have returned.

A pipe picks at most one row per cycle. The head row of a deterministic bag
and the run of a poisoned or skipped bag are picked ahead of other rows, each
group in round-robin order over the slots. The pick is registered together with the release or flush
that it causes, and the pools apply that update in the next cycle. Each pool
also keeps, for every slot, the chunk behind the head with its ready and
error bits. A slot whose previous pick released its head chunk is judged and
picked on that second chunk until the update lands, so one slot can still be
picked in every cycle. Every chunk between the first and the last of a bag
holds at least eight rows, and a bag that leaves two chunks on consecutive
picks has just taken its last row, so one chunk of lookahead is enough.

A pick takes one of eight output credits. The credit returns when the row
leaves the eight-entry output FIFO of ``mrb_fetch_issue`` for the issue
register, or when its retire record is taken. Rows leave the FIFO in pick
order whether or not their slot is parked, and the lock check holds those of
locked rows. A parked slot therefore never keeps the credits of its pipe. At
most nine rows of a slot issue after its ``park`` pulse: those behind the
eight credits, the pick in the cycle of the pulse included, and the one in
the issue register.

A slot that holds no chunk of a pool may always take one. A slot that already
holds one takes another only while the pool has at least two more free chunks
than there are slots holding none. The second chunk of margin covers the read
in the select register, whose take has not landed when the next read is
chosen. The free count therefore never falls below the number of empty
slots, so a large bag cannot starve a new bag of its first chunk.
A slot that waits for a chunk holds none and is granted within one round of
the request arbiter, and a slot that holds one waits only for its oldest read
to return, so no slot can deadlock on the pool.

.. list-table:: Rules for ``Cfg.index_chunks``
   :header-rows: 1

   * - rule
     - reason
   * - A power of two, at least ``2 * Cfg.slots_per_pipe`` and at most 256.
     - Every slot has a floor of one chunk in each pool, and a read tag
       carries seven bits of chunk number.
   * - ``8 * (Cfg.index_chunks / 2 - Cfg.slots_per_pipe)`` is at least
       the index read latency in cycles.
     - A lone bag of int64 indices then has enough reads in flight to issue
       one row per cycle. The default of 256 chunks with 64 slots leaves at
       least 64 chunks to one bag, 512 int64 or 1,024 int32 indices, against
       a memory latency of 400 cycles.

Row locks
---------

``mrb_rowlock`` serves two clients: the host (``lock_cmd``, one command at a
time) and, in ``mrb_train``, the optimizer (``opt_lock`` and ``opt_ack``)
with up to ``Cfg.optim_rows`` tickets outstanding. Every lock, from either
client, takes an entry of the ``Cfg.row_locks`` entry table. The entries are
partitioned: the host may use ``HostLocks`` (32) and the optimizer the
other 96. A client's count rises when one of its locks is placed in the
order queue. An optimizer lock counts until its entry is freed, so its ghost
(see below) counts too, and frees are subtracted a cycle late. A host lock
is no longer counted in the cycle in which its ``release_ack`` is driven, so
software never sees a released lock counted.
Host ghosts therefore hold entries outside the host count. A second count
(``entries_used_q``) covers every valid entry and the locks in the engine,
and the engine takes a lock from the order queue only while that count is
below ``Cfg.row_locks``, so the third stage always finds a vacant entry. A
lock can wait there only for a host ghost, never for an optimizer entry
beyond the optimizer's share.

A host lock is placed when ``lock_cmd`` accepts it. ``lock_cmd_ready`` stays
low in the cycle of ``lock_ack`` or ``release_ack``, because the register
file gives an acknowledge priority over the clear that a new command makes,
so a command taken in that cycle would keep the old acknowledge. Host
releases are accepted at any share. When the host and the optimizer both
offer a lock for the order queue they take turns. A host lock held back by
an acknowledge cycle does not compete, so the optimizer takes that cycle and
the host has the next turn. Optimizer locks are
taken off ``opt_lock`` at once into an intake FIFO of ``Cfg.optim_rows``
tickets and placed from its head. A lock held on the channel would block the
releases behind it, and only those releases can bring the optimizer back
under its share. Releases never wait behind locks, so the optimizer can
always release the rows it holds. Without the partition, optimizer locks
chained behind a host lock could fill the table, and the host could then
neither lock another row nor send the release that lets them go on.

Locks enter the table in the order they were placed, one per cycle, through
a three-stage engine. The first stage reads the optimizer ticket's key, the
second compares the key with every entry, and the third inserts the lock as
the newest entry of its row. The entries of one row form a chain: only the
oldest blocks requests, and each later entry names its predecessor. A lock
inserted in the cycle before is not yet seen by the compare, so the third
stage takes it as the predecessor when the keys match. The tail that the
compare saw is taken as the predecessor only while it is still valid and is
not freed in the third stage's own cycle. A lock whose predecessor has gone
heads its chain and starts blocking at once. A freed entry may be allocated
again in the next cycle, even to the lock whose compare saw it, because the
third stage and the request check both drop an entry in the cycle in which it
is freed.

A host command is compared ahead of the order queue, alone in the engine, and
holds the order queue until it has decided. A host lock of a row that the
host already holds is therefore acknowledged at once. Its place in the order
queue is skipped when it reaches the head. The count of such void places
(``void_count_q``) is subtracted from the host count at once, so a relock
never makes a later lock look beyond the share.

At the host share a host lock is not placed but compared through the engine
(state ``HostProbe``). The command is taken in the cycle of the decision,
with no place in the order queue. If the host holds the row, it is
acknowledged in the next cycle. Otherwise ``lock_cmd_full`` is driven with
``lock_cmd_ready``, and the register file completes the write with PSLVERR.

Every request that passes the check is counted in the epoch of its own cycle
(``epoch_q``) and carries that epoch on ``checked``. An entry starts blocking
when it is inserted at the head of its chain or when its predecessor is
freed. The check sees it blocking from the next cycle, and the epoch flips at
the end of the cycle in which it starts. Every request that passed without
seeing the entry is therefore in the older epoch, which the entry's
acknowledge waits for. The epoch flips only while the older epoch is empty,
either when an entry starts blocking with no drain in progress or when a
drain ends and entries started blocking during it. Those entries are
acknowledged after the next drain. Entries whose drain has ended are granted
one per cycle, the lowest entry first. An optimizer grant gives way to an
optimizer release acknowledge in the same cycle, because both use
``opt_ack``.

On release the entry is invalidated through ``inval``. In the cycle after
``inval_done`` it stops blocking, its release is acknowledged, and it becomes
a ghost that still heads its row's chain. The requests held on it are moved
to the back of the released list of their pipe and re-enter from there. Each
entry counts the requests parked on it, and the ghost is freed once that
count is zero. Only
then does its successor start blocking, so a held request waits for at most
one lock of its row and is never parked a second time by the next lock of
the chain. A host lock of the row looks for a live entry only, so a relock
while the ghost remains is placed behind it and not acknowledged at once. A
request parks only on a blocking entry, and the check treats the entry as
unblocked from the cycle before its release is acknowledged, so no request
parks on an entry that has become a ghost.
One invalidation is outstanding at a time. The next entry to release is
picked while the cache works on the last one, and ``inval`` is offered again
as soon as ``inval_done`` arrives. Entries with a release pending are picked
round robin (``mrb_rr_arb``), so at most 127 (``Cfg.row_locks - 1``) other
invalidations are picked ahead of a pending release. A pick of the lowest
entry would let optimizer locks that are released, freed and placed again in
low entries hold back the release of a higher entry without limit. ``direct`` requests pass without the
check but are counted in the epoch. A two-entry skid per pipe sits between
the check and ``checked``, so ``checked_ready`` reaches no input ready.

Held reads are kept in ``mrb_rowlock_hold``, one per pipe, with
``Cfg.hold_entries / 2`` (770) entries each. The request of a held read is
in a RAM behind ``mrb_ram_1r1w``, and flop tables hold the next pointer and
the lock of each entry and the head and tail of a list for each lock entry.
A park appends the read to the list of the lock that blocks it. A release
moves the whole list, at once, to the tail of the pipe's released list, and
the released list is read from its head, one entry per cycle while a
four-entry re-entry buffer has room. Free entries come first from a counter
of entries never used and then from a FIFO of entries returned by the reads,
so no pick searches the entries. A pool whose FIFO would exceed 4,096 bits,
as at full size, keeps it in RAM (``mrb_pool_in_fifo``), and a returned
entry can then be taken three cycles after the walk that returns it. Its
read holds its claim until it passes stage B again, so a park still finds an
entry in those cycles. Smaller pools keep the FIFO in flops. A request is
taken only while its pipe has an entry left for it (``claims_q``), so a pool
never overflows. The check keeps a count of held reads per slot and pipe.
Once the first read of a slot is held, at most eleven more reads of that
slot reach the check: up to two that left ``mrb_fetch`` before the ``park``
pulse and the nine that it can still issue (Index buffer). A slot therefore
holds at most twelve reads. Each pool is sized for every slot of its pipe at
twelve held reads plus the two check stages (64 x 12 + 2). It can therefore
fill only when every slot is parked, and reads of unlocked rows are never
stalled by it. An elaboration check stops a configuration with fewer
entries, and ``mrb_rowlock_slot_bound`` checks the twelve-read bound in
simulation.

Released reads re-enter in the order of their release and, for one lock, in
the order they were parked. The released list holds only reads of the pipe's
pool, so a released read re-enters before more than 769 other reads of its
pipe have re-entered, however often other rows are locked and released
meanwhile. A read that meets a lock again is parked on that lock's list.
Re-entry takes stage A ahead of new reads of the pipe, one read per cycle,
so a backlog of n released reads on one pipe holds new reads of that pipe
for n cycles.

An optimizer entry is held from placement until it is freed. It first waits
for the drain in progress (half a drain on average) and then for its own
drain. Each drain takes about one memory latency even when no lookup runs,
because ``direct`` reads of the gradient arrays are counted in the epochs.
With a 400-cycle memory an entry is held for about 3.5 memory latencies
plus about 100 cycles of compute, so the 96 optimizer entries limit the
top-level update rate to about 0.06 rows per cycle. This estimate has not
been measured.

The check stages, the skid and the per-epoch counts of requests in flight
are in ``mrb_rowlock_check``, and the held reads in ``mrb_rowlock_hold``. The
order queue, the optimizer intake, the turn between the clients and the share
and entry counts are in ``mrb_rowlock_order``. The release pick and the
invalidation at the cache are in ``mrb_rowlock_release``, which reports each
finished release on ``done_valid`` with its entry. The entries, the engine,
the epochs and the grants are in ``mrb_rowlock``. The lock key and ``key_of`` are in ``mrb_rowlock_pkg``, and
every pick over the lock entries uses ``mrb_prio_enc``, the release pick
through ``mrb_rr_arb``.

.. list-table:: Optimizer lock channel
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``opt_lock`` op 1
     - lock ``table_id``, ``row`` for ``ticket`` (accepted in any state)
   * - ``opt_lock`` op 2
     - release the row that ``ticket`` holds (accepted in any state)
   * - ``opt_ack`` op 1
     - the lock is granted and the row's older reads have delivered
   * - ``opt_ack`` op 2
     - the row's lines are invalidated and the lock is released

Optimizer
---------

``mrb_optim`` (training variant only) snoops ``bag_valid`` and keeps the
gradient context of every pipe and slot in a RAM. It takes the row format of a gradient bag
from ``out_fmt``. A gradient header from ``mrb_out`` is taken into a
one-entry stage while its context is read. In the next cycle it is decided:
it reserves its space and moves to a two-entry queue of headers whose beats
are due, or it waits in the stage. Beats are taken for the head of that
queue, so the next header is decided while the beats of the last one flow.
A skipped bag or a vector in error takes no ticket: its beats are dropped
and it completes with ``grad_done`` and ``count_release``. A bag whose
context has ``poisoned`` set is skipped even if its header arrives without
the error flag, so no segment poisoned at dispatch is ever written.

Every other row takes a ticket and space in two rings sized from
``Cfg.optim_beats``: half for gradients, and a quarter per port for rows. The
gradient beats are written to the gradient ring and, for
Adagrad, go through the sum of squares (sixteen multipliers, a balanced tree
of adders and a serial sum per row). The serial sum has two banks, each with
one adder shared by five lanes, and each lane adds once per pass of its
bank's adder pipeline, so ten rows are summed at once. A row takes a lane at
its first beat. An Adagrad header is decided only while more lanes are free
than there are decided Adagrad rows still waiting for their first beat. The
mean square ``S * R`` is kept per ticket, with R taken from a constant table
of 1/dim.

``mrb_optim_lock`` keeps the key (table and row) of every live ticket in
flops and marks the newest ticket of each key as its tail. A cycle after a
ticket is allocated, its key is compared with every tail. On a hit the new
ticket becomes the tail, the old tail points to it, and it is deferred until
the old tail's release is sent. A tail whose release is sent in the compare
cycle defers no one. The optimizer therefore sends at most one lock of a row
at a time, and the locks of one row in allocation order. Locks are picked
round robin over the tickets that are waiting and not deferred, so a row
that waits for a host lock never holds back the locks of other rows, and a
hot row holds one entry of the lock table however many of its updates wait.
A picked lock reads its key in a stage in front of the command register, and
releases go ahead of it. A ticket's tail and successor are cleared when its
release is sent, before the ticket returns to the free list
(``mrb_optim_lock_alloc_clear``).

On the lock acknowledge the
row and, for Adagrad, the state word are read on the bag's port into the row
ring. A row is ready once it is locked and its row, state and gradient are
in. Ready rows enter the factor pipeline (``G + m``, square root, ``+ eps``,
divide) one per cycle, picked round robin over the tickets by ``mrb_rr_arb``
because ticket numbers carry no age. SGD rows pass through it and keep the
learning rate as their factor. The elementwise engine then updates sixteen
elements per cycle and writes the new row to the port's output buffer, whose
space it reserves before it starts the row. The next row is set up (seed read
and row hash) while the current one issues its groups, so rows follow each
other without a gap. The port writes the row on client ``WriteOptRow`` and the
state word on ``WriteOptState``. When both ``wr_done`` have arrived (or the
read failed) the lock is released, and its acknowledge produces ``grad_done``
and ``count_release``. Releases are also picked round robin. Headers and their
slot contexts are taken by ``mrb_optim_intake``, lock and release commands are
issued by ``mrb_optim_lock`` and the completions by ``mrb_optim_report``.

Tickets and ring space are held by each row alone and go back as the row
finishes, in any order, so a row that waits for a long host lock holds only
its own ticket and blocks while other rows complete around it. Tickets come
from a free list (``mrb_optim_free``), a queue of returned numbers behind a
counter that hands out the numbers not used since reset. A ticket goes back
once its row has reported and the engine has read all of its blocks.

Each ring is divided into blocks of ``OptBlockBeats`` (4) beats, with a free
list per ring and a block table per ticket that maps the row's beat ``b`` to
``table[b / 4] * 4 + b mod 4``. A table has up to eight entries, for the 32
beats of the widest row, and is a RAM of ``Cfg.optim_rows * 8`` entries. Fixed
blocks leave no fragments, so a row whose blocks are counted free always finds
them. The gradient ring takes a block at every fourth gradient beat of a row
and writes its table entry. A port takes a row's blocks one per cycle before
it sends the row's read, writing both copies of its table, one for the
returned beats and one for the engine. A returned beat reads its block in one
cycle and is written in the next. The engine reads the gradient and row
tables a cycle before each ring read and frees each block with the last read
of its beats, on the port's ``block_free`` or the engine's
``grad_free_valid``. A row with a read error still passes through the engine,
which reads its blocks and frees them without writing anything. Blocks cost
padding for narrow rows: a row of dimension 16 takes a whole block in each
ring, so each port's row ring then holds 64 rows instead of 256.

Space is reserved in blocks when a header is decided and counted in
``grad_used_q`` and ``row_used_q``, while the blocks themselves are taken
later. Assertions ``mrb_optim_grad_blocks`` and ``mrb_optim_row_blocks``
check that the blocks reserved and not yet taken are always in the free
list, and ``mrb_optim_free_take`` and ``mrb_optim_free_give`` check that no
block or ticket is taken while held or given back twice. ``mrb_out`` sends a
header only against the credit that ``mrb_optim`` returns (see Output writes),
so a header is never refused for tickets or ring space
(``mrb_optim_credit_room``). A header can still wait a few cycles for an
Adagrad lane or the two-entry beat queue, both of which drain without a
lock.

.. list-table:: Optimizer latencies
   :header-rows: 1

   * - Stage
     - Cycles
   * - sum of squares, per 16-element block
     - 23, then 5 per block in the serial sum
   * - factor (``G + m`` to ``lr / e``)
     - 56
   * - elementwise, per group
     - 9, after 2 for the block table and ring reads
   * - ``mrb_fp_sqrt``
     - 27

The gradient channel and the elementwise engine each take sixteen elements
per cycle, so at dimension 128 the optimizer finishes at most one row every
eight cycles. With a 400-cycle memory a row holds its ticket, and at the top
level its lock entry, across a read and a write latency. The 128 tickets and
the 96 optimizer lock entries then bound the rate near 0.1 rows per cycle.
The rates below were measured by ``make test TEST=tb_mrb_optim`` (seed 1)
at dimension 128, with headers sent while the beats of the last one flow
unless noted, and are counted between the first and the last completion of
1,000 rows.

.. list-table:: Optimizer update rate
   :header-rows: 1

   * - Rows
     - Optimizer
     - Memory latency (cycles)
     - Rows per cycle
   * - FP32
     - SGD
     - 400
     - 0.096
   * - FP32
     - Adagrad
     - 400
     - 0.093
   * - BF16
     - SGD
     - 400
     - 0.106
   * - BF16
     - Adagrad
     - 400
     - 0.105
   * - BF16, each header after the last beat
     - Adagrad
     - 400
     - 0.091
   * - FP32
     - Adagrad
     - 100
     - 0.125
   * - BF16
     - SGD
     - 100
     - 0.125

At the top level ring space is held for longer, because the span from the
decision until the engine has read the row also covers the wait for the lock,
about one and a half memory latencies (see Row locks). At dimension 128 the
gradient ring holds 64 rows of two blocks, and each FP32 row ring holds 32
rows. With a 400-cycle memory the rings therefore bound the top-level rate
near 0.06 rows per cycle, below the bound of the tickets. ``tb_mrb_optim``
grants each lock 50 cycles after its request and does not meet this bound.

Dedup and cache
---------------

``mrb_dedup`` compares each checked request with its window of rows whose
allocating fill is in flight, keyed by table, version and row. A match becomes
a follower. Others go to ``lookup``. The window entry is the cache's fill
record: ``alloc`` names the fill record index and key in the cycle the cache
decides to allocate, and ``fill_done`` ends it (``installed`` low when the
fill was dropped for an error or an invalidation). Followers are then replayed
to ``lookup`` with ``lookup_replay`` high.

The key compare takes a stage of its own ahead of the decision, so the
decision sees only a registered match vector. ``req_ready`` is driven from a
skid entry per pipe, which takes a request that finds the compare stage full
and passes it on first when the stage moves. A request is compared
with every window entry in the first stage and with each ``alloc`` that
arrives while it waits in the second, where an entry that ends in the same
cycle no longer matches. A request that does not wait in the skid entry
takes two cycles from ``req`` to ``lookup``, and each pipe accepts one request
per cycle. A request with
``direct`` set never matches and is never a follower. ``merge_event`` is
registered and pulses in the cycle after a request becomes a follower.

``mrb_cache`` looks up one line per cycle per pipe. A row that hits in every
line is read out on ``hit`` as ``pipe_beat_t`` beats in row order, with the
scale and bias attached for quantized rows and ``reserved`` copied from the
request. A missing row goes out on ``miss`` to the ``mrb_axim`` of its pipe as
one ``mem_req_t``. ``deliver`` routes the data to the requesting bag and
``fill`` routes it to fill record ``fill_idx``. ``reserved`` is copied from
the request. A request with ``direct`` set takes no row slot and reads no tag.
It goes to ``miss`` with ``deliver`` set and ``fill`` clear in a cycle in which
no row decision is made, and it is not counted as a hit or a miss.

The tag store is 8 banks by set, with one single-port RAM per bank and way.
Every RAM is driven from its own address, enable, write and data registers,
so a read or write reaches the RAM in the cycle after its grant and a read
returns its tags two cycles after the grant. A line then takes four stages
from its grant: the pin cycle, the tag compare, the hit or victim choice, and,
for the last line of a row, the row decision. ``hit_event`` and
``miss_event`` are registered and follow the decision by one cycle.

Either pipe allocates in any way of the set. The victim is a way that has no
MSHR, is not pinned by a row of either pipe that hit it and has not been read
out yet, and is not in a way group that the other port is filling in the same
bank. Among those, a way that is invalid or holds a line whose version is below
its own table's retire watermark is taken first (lowest way), and otherwise the
next way from a round-robin pointer. If no way qualifies, the row is fetched
without allocation.

.. list-table::
   :header-rows: 1

   * - rule
     - reason
   * - The pins of both pipes are matched against the set one stage before the
       victim choice. The hit decided one cycle earlier on either pipe is added
       to them.
     - The full pin match is too long for the victim stage at 400 MHz.
   * - The data array is 8 banks (by set) of 2 way groups, one single-port RAM
       each. A group of a bank that has an MSHR of the other port reserved or
       filling is not a victim candidate. When the two pipes reserve in one
       group of one bank in the same cycle, pipe 1 gets no MSHR.
     - Fill beats are never held back, so the two ports' fills must never
       write one RAM in one cycle. A read waits for the writes of its RAM.
   * - A tag write is granted only to a bank with no read granted in the
       cycle before, and its way stays busy for one cycle after the drain.
     - The write reaches the RAM a cycle after the drain. A lookup that read
       the old tag just before it finds the way busy in its hit stage.
   * - The cache keeps a copy of the 64 retire watermarks. Lane ``p`` of
       ``mark_table`` and ``mark_version`` reads table ``2k + p`` in cycle
       ``k`` of a sweep of 32 cycles.
     - The copy only steers victim choice. It trails the true watermark by at
       most one sweep and is never ahead of it.

``inval`` drops the lines of one row in every version. ``inval_done`` is
pulsed when no line of the row is valid and no fill of it in flight can still
install. One release is taken at a time, and the next can be taken in the
cycle after ``inval_done``.

``mrb_cache_inval`` keeps for each table the largest line count of any row
that the cache has allocated for it since reset, and a release looks up that
many lines of the row. The count is never lowered, so after a commit to
smaller rows a release still looks up the lines of the larger ones. Line
``l`` of a row is in set ``base ^ l``, so up to eight lines fall in eight
different banks, and each bank has an invalidation read lane of its own. A
release reads a round of up to eight lines in one cycle, and a row of more
than eight lines takes a second round. Each lane compares the table, row and
line of all ways, whatever their version, and the matching ways are cleared
in the cycle the tags return, two cycles after the grant. No tag write of the
bank can reach its RAM between that read and the clear. ``inval_done``
follows one cycle after the last clear.

In the first cycle of the walk every fill record of the row is marked. A
marked fill still delivers to its own requester, but its lines are written
as invalid and ``fill_done`` reports it as not installed, so its followers
are replayed as misses. A lookup of the row that is in the pipe while the
walk is active is decided as a miss and does not allocate.

An invalidation lane takes its bank ahead of both lookup pipes, for one
cycle per round, and waits while a tag write is pending in its bank. A tag
write holds the lookups of its bank for two cycles (the cycle it waits for
the bank to be free of reads and the write), so no release holds a bank
longer than a fill does. With no tag write pending in the row's banks, a
release takes the cycles below from the cycle it is accepted to
``inval_done``, both counted. ``tb_mrb_cache`` fails above them.

.. list-table:: Release cost
   :header-rows: 1

   * - Largest row of the table
     - Rounds
     - Cycles
     - Cycles a bank is held
   * - 1 to 8 lines
     - 1
     - 5
     - 1
   * - 9 to 16 lines
     - 2
     - 6
     - 2

``make test TEST=tb_mrb_cache`` (seed 1) measured 5 cycles for released rows
of 2 and 4 lines and 6 cycles for a row of 9 lines. Under its random traffic,
where tag writes can be pending in the row's banks, 649 releases took 5.9
cycles on average and 9 at most.

Memory ports
------------

``mrb_axim`` owns the port's read IDs. One ID serves one row, one auxiliary
read or one optimizer read for its whole life, so the beats of a read return
in order. Row misses, auxiliary reads and optimizer reads take IDs round
robin. A row is split
into bursts of up to ``Cfg.max_burst_beats`` beats that never cross a 4 KiB
boundary. For INT8 and INT4 rows the beat that holds the scale and bias is
read first as a burst of its own. ``beat`` carries the row's data beats to
the pool in order, with the scale and bias attached and ``error`` set once any
beat of the row returned SLVERR or DECERR. ``fill`` carries every beat of an
allocating row to the cache and is always accepted. ``aux_req`` and
``aux_beat`` carry descriptor, offset, index and weight reads of up to four
beats for ``mrb_fetch``, which has reserved space for them. ``reserved`` of
the ``mem_req_t`` is copied into every beat of the row. In ``mrb_train``,
``opt_read`` carries reads of up to 32 beats for ``mrb_optim`` and
``opt_beat`` returns their beats in order with the read's tag, always
accepted. As for rows, ``error`` is set on a beat once any beat of the read
so far returned SLVERR or DECERR.

The write side (``mrb_train``) serves four clients per port, indexed by
``write_client_e``. A client offers a run on ``wr_run`` (a 64-byte aligned
address, 1 to 32 beats and a tag), then exactly that many beats on
``wr_beat`` with their strobes, ``last`` on the final one. The port takes one
run at a time, round robin over the clients with a run waiting, and cuts it
into bursts of at most ``Cfg.max_burst_beats`` beats that never cross a 4 KiB
boundary as its beats arrive. The last beat of a burst takes a free write ID
(one of ``Cfg.write_ids``) and puts the burst's AW into a four-entry queue.
Beats wait in a 16-beat buffer and are read out to W only once their whole
burst is in it, so WVALID never drops inside a burst and W never waits on AW.
B responses are registered and counted down per run. When the last burst of
a run has its response, ``wr_done`` is pulsed to the run's client with its
tag and ``error`` set if any burst of the run got SLVERR or DECERR. Runs
complete in any order. AW, W and BREADY stay low until the cycle after the
synchronized reset release, as RREADY does.

Read data is never held back except by ``beat_ready``, which comes from the
pool's input FIFO.

Pipes
-----

``mrb_pool`` takes port beats and cache beats through a round robin at its
input. In deterministic order a beat with ``reserved`` clear belongs to its
bag's head row and goes straight to the accumulators. A reserved row that
becomes the head before its first beat arrives does the same. Every other
reserved row waits in the reorder window, which holds ``Cfg.window_rows`` rows
and ``Cfg.window_beats`` beats per pipe, linked per row in one RAM, and drains
a row once it becomes the head. ``window_release`` returns the space of a
reserved row when its last beat enters the pipe, whichever way it came.

``head`` reports the next position to be summed in a deterministic bag, at
most one slot per cycle. It always carries the slot's current head, so an
update that waits behind others is never older than one already sent. A bag's
``done`` waits until its head has stopped moving and its last update has been
sent, so no update reaches a slot after it is reused. The head update, the
retired run that a head has reached and the ``done`` pulse are each picked
lowest slot first with ``mrb_prio_enc``, and the picked slot's state is read
through the one-hot grant rather than through the encoded index.

Beats go through ``mrb_dequant``, which returns up to 64 binary32 lanes with
the index of the first element, and then to the accumulators. The lanes of
``mrb_dequant`` run without an enable. A beat is accepted only while fewer
than 16 beats are held in the unit (in the lanes, the output buffer and the
skid), so every beat finds a free entry in the 16-entry output buffer. An
INT4 beat enters as two halves and is accepted with the second. The buffer
is read into a two-entry skid only when the skid has room for the data with
``out_ready`` low, and an empty skid passes the read data straight out. This
keeps ``out_ready`` away from the lanes and the buffer macros, and the unit
moves one beat per cycle while its output is ready.

Each of the 64 lanes is an ``mrb_dequant_lane``. It forms the product of the
integer element and the scale significand, normalizes it to binary32 and adds
the bias in its own ``mrb_fp_add``, and it widens a float element and passes
it through the same adder with -0. ``mrb_dequant`` keeps what the lanes share:
the unpacking of the beat, the scale decode, the sideband pipeline, the
credits, the output buffer and the skid.

A beat from ``mrb_dequant`` enters a two-entry skid in ``mrb_pool_acc``
together with its banks, its weight and the copy count of its bag, which are
worked out from the slot context on the way in. ``in_ready`` is therefore the
skid's count alone, and the copy pick below starts from flops. The weight
multipliers behind the skid and their operand registers run without an
enable, and a beat issues to the read-modify-write pipe exactly four cycles
after it leaves the skid. The accumulator RAM of a pipe
has four banks of sixteen lanes and holds eight groups of four words per
slot. A row of dimension ``d`` uses the first ``ceil(d / 64)`` groups, and a
beat must not add into a word that one of the four beats taken before it
is still adding into.

In arrival order the groups that a row does not use hold further copies of
the accumulator, so that the rows of one bag add into different words. Copy
``c`` of group ``g`` is placed at group ``g + c * 8 / K``, where ``K`` is the
number of copies of the bag, set when the bag opens:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Bag
     - Copies ``K``
   * - deterministic order, any dimension
     - 1
   * - arrival order, dimension up to 128
     - 4
   * - arrival order, dimension 136 to 256
     - 2
   * - arrival order, dimension above 256
     - 1

A beat goes to the lowest copy of its word that none of the four beats before
it uses, and it is held in the skid only when every copy is in use. The
beats of one row may land in different copies, because each element of a row
is in exactly one beat and is added once, whichever copy holds it. A lone bag
of BF16 rows of dimension 128, whose rows all touch the same four words, is
therefore taken at one beat per cycle. A deterministic bag keeps one copy, so
its sum follows the reference model add for add. The write-back merge and the
forwarding compare the physical group, so they treat copies as separate
words. A drain read that has waited for its bank holds the skid for one
cycle to make a free slot.

``done`` is pulsed when every row of a bag is accounted for, with the number
of rows counted for MEAN and the error flag. Each slot keeps the number of
rows still to come, loaded from ``bag.rows`` when the bag opens, and its error
flag, loaded from ``bag.poisoned``. A poisoned bag without rows, which gets no
poison run, therefore still completes in error. Row beats in error and poison
runs set the flag later.

A retired run enters a one-entry record before the heads and the row counts
take it, so ``retire_ready`` is driven from flops. The record is taken in the
cycle after it is loaded, and the next run can be loaded in that same cycle,
so one run is accepted per cycle. It is held only while a run of its ordered
bag is waiting that it does not continue. A row whose
last beat is written back and a retired run are registered as one-hot slot
vectors, and the retire count is registered once per group of 16 slots. In
the next cycle every slot subtracts its retire count and its row in one
adder, with the row as the carry in, and sets its done flag when the result
is zero. No slot's count is read through a slot index, and ``done`` follows
the write of a bag's last row by three cycles. The input stage, the slot
context and the accumulators are in ``mrb_pool``, the heads and retired runs
in ``mrb_pool_head`` and the row counts and the ``done`` pick in
``mrb_pool_rows``.

After ``done``, ``mrb_out`` asks for the accumulator with ``drain`` and
receives it on ``acc`` as beats of sixteen binary32 lanes. The pool queues two drain commands, so the vectors of one pipe
leave back to back. When the last stream beat of the vector is accepted,
``mrb_out`` pulses ``slot_free`` and ``count_release``. After the completion
record of a job is accepted it pulses ``job_done``.

A drain folds the copies into one vector. The written bits of the slot are
copied when the drain starts, and the reader then takes each output word in
turn: copy 0 always, and a later copy only if a row wrote it. The reads pass
through two adder levels of sixteen lanes. Each level adds the copies of a
word in pairs, so four copies leave as ``(c0 + c1) + (c2 + c3)``, and a word
that is alone at a level passes through its adder with -0.0 as the other
operand, which returns it unchanged. MAX takes the larger of each pair
instead. A copy that no row wrote takes no part, and a word with no copy
written leaves as +0.0. The zero-row rule and the lane mask are applied to
the folded word, and MEAN is scaled in ``mrb_out`` after the fold. The fold
never stalls. Its output goes into a 16-entry FIFO, and the reader issues a
word only while the words in the fold and in the FIFO leave room for it. A
vector whose rows never met at the input drains at one word per cycle, and
one with every copy written takes ``K`` reads per word. Since the number of words times ``K`` is at most 32 for every
dimension, no drain takes more reads than a vector of dimension 512.

In arrival order an element passes through the rows of its copy and at most
two fold additions. With ``m`` copies written, no copy holds more than
``P - m + 1`` of the bag's ``P`` rows, so an element of a bag still passes
through at most ``P - 1`` additions and the error bound of the specification
holds.

The input FIFO of the pool reads its RAM ahead into a four-entry head buffer
without looking at the consumer's ``ready``, which keeps the pool's take out
of the RAM enable path.

The MEAN scale of a bag is ``1 / rows`` from ``mrb_fp_recip``, which converts
the count and divides in ``mrb_fp_div``. A bag starts its division in the
cycle after its ``done`` at the earliest, one bag per cycle, lowest entry
first, with its count read through the one-hot grant. Its scale arrives 21
cycles later. An empty bag divides by infinity and gets a scale of
zero. MEAN bags therefore leave at the full output rate.

Output writes
-------------

With ``Train`` set, ``mrb_out`` keeps its per-queue order and its MEAN and
conversion path, but the packed beats go to the write clients of the ports
instead of the stream, which is tied idle. A lookup bag's target address
(``bag.target_addr``) is kept in a RAM by pipe and slot and joins the beat
one stage after the accumulator beat is taken. At the head of the output
buffer each vector first offers its run on client ``WriteVector`` of its
pipe's port, with ``beats`` set to the vector size over 64 bytes, rounded up.
Its beats follow with strobes on the vector's bytes only. A run takes one of
64 tags per port, issued in order, and the run waits while the next tag is
still out. The tag keeps the queue, ``job[0]`` and bag of the run until its
``wr_done``. ``slot_free`` and ``count_release`` are pulsed one cycle after
the last beat is accepted.

A gradient bag (``bag.grad``) is drained like a vector but leaves on the
gradient channel to ``mrb_optim``. A header (``grad_vec_t``, with the pipe,
slot and the bag's read error) is sent first, then the accumulator beats pass
through unchanged until ``last``. Its MEAN mode never waits for a scale. The
slot is freed when the last beat is taken, without ``count_release``, which
``mrb_optim`` sends. A gradient free uses the other ``slot_free`` lane when a
vector frees a slot in the same cycle.

A gradient bag is selected only against optimizer credit, because its header
would otherwise head the drain order while the optimizer holds its space
behind a locked row, and the vectors of every queue would wait behind it.
``mrb_out_credit`` counts the optimizer's free tickets, gradient ring blocks
and row ring blocks of each port, less those of the headers already selected.
The need of each bag is taken from its dimension and format at dispatch by
``opt_need_of``, the one definition that both units use: ``ceil(dim / 16)``
gradient beats and the row's data beats in the table's format, each rounded
up to blocks of four beats. A queue whose head is a gradient bag is offered to
the arbiter only while a ticket and the bag's ring blocks on its pipe's port
are free, so it is skipped and the other queues are served while it waits.
Each queue keeps the gradient, MEAN and ``job[0]`` bits of its head bag in
registers beside its head pointer, loaded when the head moves, so neither the
credit term nor the select reads them through the head's slot.
The select takes the credit. ``mrb_optim`` gives it back on ``credit`` as it
frees its own space: a skipped header's at its decision, each block once the
engine has read it, and a ticket at its return. Each queue's
fit is registered to keep the compare out of the select path. The take lands
a cycle after the select, so every fit is held low for two cycles after a
take, and a queue's fit for one cycle after its head moves.

Part of the optimizer is kept for queues with no gradient bag in it.
``mrb_out_credit`` counts each queue's bags from the select to the bag's
``grad_done``, which comes once for every gradient bag sent, skipped ones
included. A queue whose count is zero is idle, and its head fits as above.
The head of a busy queue fits only if more tickets are free than there are
idle queues and, while any queue is idle, the gradient ring and the row ring
of the bag's port each still hold the reserve once the bag's blocks are
taken. The reserve is the need of an FP32 row of dimension 512 (8 blocks in
each ring), or the whole ring where that is smaller, as at ``MrbLayoutCfg``.
A queue whose bags wait behind a locked row therefore takes at most one
bag's space out of the reserve, the bag it sent while idle. The count of idle queues is registered
and lags the bag counts by a cycle. To avoid judging a busy queue on a stale
count, its fit is also held low for two cycles after a ``grad_done`` that
empties a queue. Assertion ``mrb_out_credit_take_reserve`` checks the
reserve at every take of a busy queue.

Each queue keeps one counter per value of ``job[0]``, raised when a bag of
that job is selected and lowered by the bag's vector ``wr_done`` or its
``grad_done``. The select reaches the counters through a register, so a bag
is counted in the cycle after its select and the queue arbiter stays off the
counter path. The counters also collect the lowest bag with a write error
(``OUT_WRITE``) and with an optimizer error (``OPTIM_MEM``). Once every bag
of the job held in ``job_end`` has been selected, the job's record becomes
due, with its code and bad bag so far (descriptor checks, then ``ROW_READ``).
This happens two cycles after the last select at the earliest, when the
counter already holds the last bag.
The record is written on client ``WriteRecord`` of port 0 when its counter
is zero, one record per queue at a time, to
``cpl_base + (ring_index mod 2^ring_log2) * 64``. The round robin over the
due queues picks a record in one cycle and the record, with its address and
bad bag, is built from the picked queue in the next, so the arbiter does not
reach the address adder. The run tag is the queue.
The job's ``job_end`` stays held until the record's ``wr_done``, and the
next job end of the queue waits in ``mrb_fetch`` meanwhile. At most two jobs
of a queue therefore have bags in flight, the one whose record is due and the
one after it, and ``job[0]`` tells them apart.

.. list-table:: ``job_done`` in the training variant
   :header-rows: 1

   * - Record write
     - ``error``
     - ``first_bad_bag``
   * - completed
     - the record's code
     - the record's bad bag
   * - error response, record code ``NONE``
     - ``OUT_WRITE``
     - 0xFFFFFFFF
   * - error response, record in error
     - the record's code
     - the record's bad bag

Dividers
--------

``mrb_fp_div`` divides two binary32 operands with one rounding to nearest
even. Subnormal operands and results are kept, and every NaN result is
``0x7FC00000``. It accepts one operation per cycle, never stalls, and returns
each result with its tag exactly 19 cycles after ``in_valid``. A user that can
refuse results must hold room for every operation in flight before it starts
one.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``in_valid``, ``a``, ``b``, ``in_tag``
     - in
     - operation, quotient ``a / b``, tag of ``TagWidth`` bits
   * - ``out_valid``, ``result``, ``out_tag``
     - out
     - result pulse and the operation's tag
