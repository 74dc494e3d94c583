Microarchitecture
=================

Mareeba-EMB is built from eleven units on one clock. Every unit takes the
configuration struct ``mrb_cfg_t`` as its parameter ``Cfg`` and the types of
its outer ports as type parameters. The shared types are in ``mrb_pkg``. This
manual describes the interfaces between the units as the top level
(``mrb_infer``) wires them. The behaviour seen at the block's ports is in the
interface specification.

Conventions
-----------

A channel with ``valid`` and ``ready`` transfers when both are high. A source
never lowers ``valid`` or changes the payload before the transfer, and
``valid`` never depends on ``ready`` in the same cycle. A channel without
``ready`` is a pulse that the sink must always accept. Channels that carry one
lane per pipe are packed arrays indexed by pipe. Pipe ``p`` owns port ``p``.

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
descriptors read, and returns it on ``queue_consumer``.

``job_pending[q]`` is high while queue ``q`` is enabled and its producer and
consumer differ. ``mrb_fetch`` reads the descriptor at
``ring_base + (consumer mod 2^ring_log2) * 128`` and pulses ``job_take`` with
the queue once both beats have arrived, which advances the consumer. Pause
does not stop descriptor reads.

``offer_valid[q]`` says that queue ``q`` has its next bag formed (offsets
read, row count known). It stays high until that bag is granted or the job stops. ``offer[q]``
carries the bag's row count, which deficit round robin charges. ``mrb_qsched``
grants at most one bag per cycle, with the queue, the pipe and a free slot of
that pipe, only to a queue whose ``offer_valid`` is high in that cycle and that is not paused and is below its slot
cap. The slot leaves the free list when ``grant_valid`` and ``grant_ready``
are both high. ``slot_free`` returns it.

In the cycle that ``mrb_fetch`` accepts a grant it drives ``snap_table``,
reads ``snap`` (combinational from ``mrb_tblver``), pulses ``snap_take``
(which increments the count entry in ``snap``) and pulses ``bag_valid`` with
the full bag context. ``mrb_pool`` of ``bag.pipe`` and ``mrb_out`` both take
the bag.

``job_end`` follows the last ``bag_valid`` of a job and precedes the first bag
of the next job of the same queue. It carries the number of bags dispatched
and any error found by ``mrb_fetch`` with the lowest bag it concerns. A job
rejected before dispatch sends ``job_end`` with no bags.

Version snapshots
-----------------

A commit accepted in cycle ``t`` is visible to ``snap`` from cycle ``t+1``, and
``commit_ack`` is pulsed in that cycle with the table and new version. A
snapshot in the same cycle as the commit sees the old version. ``snap_take``
and a commit on the same table in one cycle increment the old version's entry.

``count_release`` decrements an entry. A superseded entry at zero is freed.
``mark_table``/``mark_version`` give the cache the retire watermark of a table
(combinational). Lines whose version is below it are invalid.

Row requests
------------

``mrb_fetch`` issues one ``row_req_t`` per cycle per pipe for every index in
range. Rows under the zero or skip policy, and the remaining rows of a
poisoned bag, never issue. They are reported on ``retire`` instead, as a run
of ``count`` rows starting at ``seq``. A request carries the bag's slot, its
position ``seq`` in the bag, the table, version and row, the row's byte
address, format, dimension, number of data beats and weight.

``mrb_rowlock`` passes each request to ``checked`` with ``epoch`` set, or
parks it in its hold queue when the row is locked. It pulses ``park`` with the
slot when it parks a request and ``unpark`` when that request re-enters.
``mrb_fetch`` issues no row of a parked slot between the two. The hold queue
holds one request per slot plus those in flight between issue and the check.

``delivered`` is pulsed by ``mrb_pool`` with the request's epoch when the last
beat of a request is accepted at the pipe input. The lock acknowledge waits
until every request of the older epoch has been delivered. On release,
``mrb_rowlock`` sends ``inval`` and waits for ``inval_done`` before it frees
the held requests and pulses ``release_ack``.

Dedup and cache
---------------

``mrb_dedup`` compares each checked request with its window of rows whose
allocating fill is in flight, keyed by table, version and row. A match becomes
a follower. Others go to ``lookup``. The window entry is the cache's fill
record: ``alloc`` names the fill record index and key in the cycle the cache
decides to allocate, and ``fill_done`` ends it (``installed`` low when the
fill was dropped for an error or an invalidation). Followers are then replayed
to ``lookup`` with ``lookup_replay`` high.

``mrb_cache`` looks up one line per cycle per pipe. A row that hits in every
line is read out on ``hit`` as ``pipe_beat_t`` beats in row order, with the
scale and bias attached for quantized rows. A line with reads pending is never
chosen as a victim. A missing row goes out on ``miss`` to the ``mrb_axim`` of
its pipe as one ``mem_req_t``. ``deliver`` routes the data to the requesting
bag and ``fill`` routes it to fill record ``fill_idx``.

``inval`` drops the lines of one row in every version. ``inval_done`` is
pulsed when no line of the row is valid and no fill of it in flight can still
install.

Memory ports
------------

``mrb_axim`` owns the port's read IDs. One ID serves one row or one auxiliary
read for its whole life, so the beats of a row return in order. A row is split
into bursts of up to ``Cfg.max_burst_beats`` beats that never cross a 4 KiB
boundary. For INT8 and INT4 rows the beat that holds the scale and bias is
read first as a burst of its own. ``beat`` carries the row's data beats to
the pool in order, with the scale and bias attached and ``error`` set once any
beat of the row returned SLVERR or DECERR. ``fill`` carries every beat of an
allocating row to the cache and is always accepted. ``aux_req`` and
``aux_beat`` carry descriptor, offset, index and weight reads of up to four
beats for ``mrb_fetch``, which has reserved space for them.

Read data is never held back except by ``beat_ready``, which comes from the
pool's input FIFO.

Pipes
-----

``mrb_pool`` takes port beats and cache beats through a round robin at its
input. In deterministic order, rows that are not their bag's head wait in the
reorder window. The window holds ``Cfg.window_rows`` rows and
``Cfg.window_beats`` beats per pipe, linked per row in one RAM, and drains a
row once it becomes the head. Because ``pipe_beat_t`` does not yet say whether
a row was issued with window space, the pool sends no ``head`` updates, so
``mrb_fetch`` reserves space for every row of a deterministic bag except its
first, and ``window_release`` returns the space of every such row. Beats go through ``mrb_dequant``, which returns up to 64
binary32 lanes with the index of the first element, and then to the
accumulators. ``head`` reports the next position to be summed in a bag, and
``window_release`` returns window space that ``mrb_fetch`` had reserved.

``done`` is pulsed when every row of a bag is accounted for, with the number
of rows counted for MEAN and the error flag. ``mrb_out`` then asks for the
accumulator with ``drain`` and receives it on ``acc`` as beats of sixteen
binary32 lanes. When the last stream beat of the vector is accepted,
``mrb_out`` pulses ``slot_free`` and ``count_release``. After the completion
record of a job is accepted it pulses ``job_done``.
