Protocol models
===============

The row lock, row patch, cache fill, invalidation and version protocol is checked with three Murphi models. The first two were run before the RTL was written, and the lock pipeline model after the lock engine was pipelined. All are in ``formal/murphi/`` and are run by ``make model``, which translates each with rumur (Debian package ``rumur``), compiles the C with ``gcc -O2 -mcx16`` and runs the verifier in ``build/model/``. The target is not part of CI.

Each model carries row contents as a tag of row number and data generation. Generation 0 is the initial row, and every patch or optimizer update writes the next one. A gather checks every beat it receives against this tag. Idle records are undefined when they are freed, and both models restart from reset once all their work has finished, so a state in which work is pending and no rule can make progress is reported as a deadlock.

Row protocol model
------------------

``mrb_row_protocol.m`` is a message-level model of mrb_fetch, mrb_rowlock, mrb_dedup, mrb_cache, mrb_tblver and two lock clients. Each step of a request, a lock and a client is a separate rule, except where noted under modelling choices, so the interleavings of the units are explored.

.. list-table::
   :header-rows: 1

   * - item
     - size in the model
   * - bags
     - 2, each issuing 2 row requests and keeping both in flight
   * - rows
     - 2, sharing one cache set, 2 beats each
   * - cache
     - 1 line (one set, one way)
   * - MSHRs, dedup entries, lock entries
     - 1 each
   * - request stages between issue and lock check
     - 1
   * - hold queue
     - 3 (bags plus stages before the lock check)
   * - versions of the table
     - 2 (one commit per run)
   * - lock clients
     - a row patch and an optimizer read-modify-write, both on row 0, one after the other

A request passes the lock check, is parked in the hold queue if its row is locked, becomes a dedup follower or looks up the cache, and then hits (reading the line beat by beat), merges into the MSHR, allocates the line through the MSHR (filter hit) or is fetched without allocation. The allocation is chosen freely, which stands for the recent-miss filter. Followers and merged requests are replayed into the lookup when the fill ends. A request that passes the lock check is counted in the current epoch and leaves the count when its last beat is delivered.

A client sends lock and release messages to the lock table and receives the two acknowledges. The lock is inserted at the lock check and flips the epoch. It is acknowledged when the older epoch count is zero. The patch then writes its two beats one at a time, and the optimizer reads the row on its own path before it writes. A release invalidates the line of the row for every live version, kills an MSHR filling it, frees the lock and the held requests and acknowledges. A client that receives an acknowledge it is not waiting for, and a lock table that receives a release for an entry it does not hold, stop the run with an error.

A bag captures the current version at dispatch and increments its count. The count is decremented when the last row of the bag is delivered. The retire watermark advances when the oldest version is superseded and its count is zero, and lines below it count as invalid at lookup.

Cache pipeline model
--------------------

``mrb_cache_pipe.m`` is a cycle-level model of one lookup pipe. One rule is one clock edge. The lookup stage reads the tag array and the MSHR table and chooses hit, merge, allocation (with its victim way and MSHR) or bypass. The write stage, one cycle later, writes the MSHR table and the pending-read count, and places tag writes in the tag-write buffer. The buffer writes one entry into the tag array in each cycle in which the lookup stage is empty. Memory beats and hit reads of the data array are separate rules that can occur in any cycle.

.. list-table::
   :header-rows: 1

   * - item
     - size in the model
   * - requests
     - 3, each to one of 2 rows
   * - cache
     - 1 set of 1 way, one line per row, 2 beats per line
   * - MSHRs
     - 2
   * - tag-write buffer
     - 2 entries
   * - row patch
     - one, on row 0, invalidating through the lookup pipe

The patch locks row 0 (new requests for it wait), waits until no request for row 0 is in flight, writes the new row, sends its invalidation down the pipe and frees the lock when the invalidation has left the write stage. Requests for row 1 run on throughout, so the release meets their allocations, evictions and fills.

The hazard handling in the model is set by constants, and each can be set to 0 to reproduce its counterexample.

.. list-table::
   :header-rows: 1

   * - constant
     - value run
     - effect when 1
   * - ``PENDING_GUARD``
     - 1
     - a way with pending hit reads is never chosen as victim
   * - ``STAGE_FORWARD``
     - 1
     - the lookup stage sees the allocation, hit or invalidation held in the write stage
   * - ``BUFFER_FORWARD``
     - 1
     - lookups and invalidations see tag writes still in the tag-write buffer
   * - ``MERGE_REPLAY``
     - 1
     - a merge whose fill has ended by the write stage is replayed at once
   * - ``RELEASE_DRAIN``
     - 0
     - the lock is freed only when the tag-write buffer is empty

In the row protocol model ``HOLD_FIX`` set to 0 gives a hold queue of one entry that stalls the request path when full, and no issue restriction.

Lock pipeline model
-------------------

``mrb_lock_pipe.m`` is a cycle-level model of the lock table of ``mrb_rowlock`` and the lock check of ``mrb_rowlock_check``, as the microarchitecture describes them (Row locks). One rule is one clock edge. In each edge the check port takes one request, new or re-entering, against the entry states of the cycle before, one read may deliver its last beat, the cache may finish the outstanding invalidation, and one client lock may be placed into the three-stage engine. The host and the optimizer issue locks and releases between edges.

.. list-table::
   :header-rows: 1

   * - item
     - size in the model
   * - lock entries
     - 3, with shares of 2 for the host and 1 for the optimizer
   * - clients
     - the host and the optimizer, one lock at a time each, on either of 2 rows
   * - reads
     - 2, each of either row, in flight, held or ready to re-enter
   * - engine
     - key read, compare and insert stages, one lock placed per cycle
   * - invalidation
     - one outstanding, the next release picked while the cache works

The model keeps entry chains per row with a predecessor per entry, the ghost of a released entry until its parked reads have re-entered, the two epoch counts of reads in flight, and the drain that an acknowledge waits for. Entries that start blocking during a drain are acknowledged after the next one. A share counts an entry until it is freed and a lock in the engine from its placement.

Two constants set the insert stage's hazard handling, and each can be set to 0 to reproduce its counterexample.

.. list-table::
   :header-rows: 1

   * - constant
     - value run
     - effect when 1
   * - ``TAIL_RECHECK``
     - 1
     - the insert stage takes the tail that the compare saw only if it is still live, holds the same row and is not freed in the insert cycle
   * - ``INSERT_BYPASS``
     - 1
     - the insert stage takes the lock inserted in the cycle before as the predecessor when the rows match

With ``TAIL_RECHECK`` at 0 the model fails "one blocking entry per row". The optimizer's ghost of row 0 is seen by the compare of a host lock of row 0 and freed before the insert, and the freed entry is allocated to another lock in the next cycle, so the host lock chains behind an entry of another lock and starts blocking while that lock blocks. With ``INSERT_BYPASS`` at 0 it fails the same invariant, because two locks of one row placed in consecutive cycles both find no entry of the row in the compare and both start blocking.

The model checks that at most one entry of a row blocks, that the host and the optimizer never hold one row together, that no read of a row is in flight while a client holds its lock, that a re-entering read is never parked again, and, as rumur liveness properties, that from every state a state is reachable in which every placed lock has been acknowledged and every held read has resumed.

Not covered by this model: the host relock at the host share (``HostProbe``) and the relock acknowledged at once, the hold queue's layout and its re-entry order (any waiting read may take the check port), two pipes and their skids, ``direct`` reads, optimizer tickets beyond one, and the cache itself, whose invalidation is a single step that may end in any cycle.

Checked properties
------------------

.. list-table::
   :header-rows: 1

   * - class
     - property
     - model
   * - ownership
     - a filling line is owned by exactly the MSHR that fills it, and an MSHR owns at most one way
     - both
   * - ownership
     - one MSHR per row, one fill leader per MSHR, a dedup entry only with its fill
     - both
   * - ownership
     - a lock entry has one owner, and a row is written only under its own lock
     - row protocol
   * - data
     - no gather returns beats of another row or a mix of two generations
     - both
   * - data
     - a valid line holds the row in memory unless the row is locked for writing, so no line is installed from a fill that an invalidation overtook
     - both
   * - data
     - a hit with pending reads names a valid line
     - cache pipeline
   * - data
     - a request reads the row of its own bag's version, never a retired one
     - row protocol
   * - data
     - no request reads a row while its lock is held for writing, and the optimizer never reads a torn row
     - row protocol
   * - order
     - a gather that passes the lock check after a release acknowledge sees the new row
     - both
   * - progress
     - no deadlock (rumur stuttering detection), and the request path never stalls on a locked row
     - both, the stall check in the row protocol model

Results
-------

All three models pass as given in ``formal/murphi/``. The figures below were produced by ``make model`` on an 8-thread host, which took 36 s in all including translation and compilation.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time
     - result
   * - ``mrb_row_protocol``
     - 8,015,023
     - 35,402,543
     - 26 s
     - pass
   * - ``mrb_cache_pipe``
     - 45,299
     - 204,741
     - under 1 s
     - pass
   * - ``mrb_lock_pipe``
     - 69,106
     - 244,226
     - 1 s
     - pass

The counterexamples below were found by the same models with the named constant set to 0. In the cache pipeline model no fill is ever killed by a release, because the lock drains every request for the row first. This was checked by adding that invariant to a copy of the model.

Counterexamples and the rules they set
--------------------------------------

Full hold queue
~~~~~~~~~~~~~~~

With ``HOLD_FIX`` at 0 the row protocol model fails "request path never stalls on a locked row" after 559 states. The patch locks row 0, and the first request of bag 1 for row 0 is parked. Bag 1 then issues row 0 again, and that request reaches the lock check with the one-entry hold queue full. The request path stops, so no request of any bag for row 1 passes until the patch is released, although row 1 is not locked. With the stall check removed, the same configuration explores 10,032,705 states in 93 s and finds no deadlock, so at this size the fault is a loss of throughput on every queue during each lock, not a hang.

The specification must state:

* After a request of a bag is parked, the issuer issues no further row of that bag until the parked request has re-entered the lock check.
* The hold queue has one entry per accumulator slot (128) plus one per request stage between row issue and the lock check, so it is never full when a request must be parked.

Hit evicted before it is read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``PENDING_GUARD`` at 0 the cache pipeline model fails "pending reads name a valid line" after 10,908 states. A request for row 1 hits the valid line and waits for the pipe input to read it. A miss for row 0 that allocates chooses the same way as victim, because the way is not being filled, and the fill for row 0 writes its beats over the data that the hit has yet to read.

The specification must state:

* Every way keeps a count of pending hit reads, incremented when the hit is decided and decremented when its last beat is read.
* A way with a nonzero count, or one being filled, is never chosen as victim. If no way qualifies, the row is fetched without allocation.

Two misses in consecutive cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``STAGE_FORWARD`` at 0 the model fails "two misses took one mshr" after 319 states. A miss for row 0 chooses MSHR 0 in the lookup stage. The next miss, one cycle behind, reads the MSHR table before the first has written it and chooses MSHR 0 too. The same window also lets two misses choose one victim way and a hit be decided on a way that the write stage is allocating.

The specification must state:

* The lookup stage compares against the operation in the write stage and treats its MSHR and way as taken, its allocated tag as filling and its invalidated tag as invalid.
* A hit decided in the write stage counts as a pending read for the lookup behind it.

Release racing an eviction
~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``BUFFER_FORWARD`` at 0 and one MSHR, the model fails "filling way owned by its mshr" after 3,786 states. A miss for row 1 evicts the line of row 0, and its tag write (row 1, filling) is still in the tag-write buffer. The release invalidation of row 0 reads the tag array, finds row 0 and writes invalid over the way that the row 1 fill now owns, so the fill writes data into a way that a later allocation can take. With both MSHRs the same gap first fails "one mshr per way", because two allocations choose the way. Freeing the lock only when the buffer is empty (``RELEASE_DRAIN`` at 1) is not enough on its own. Again with one MSHR, it fails "pending reads name a valid line" after 5,171 states, because a hit is still decided on a way whose eviction waits in the buffer.

The specification must state:

* Lookups and row invalidations match the entries of the tag-write buffer as well as the tag array, and the newest write to a way wins.
* A release frees its lock once its invalidation has been written into the tag-write buffer.

Merge after the fill has ended
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``MERGE_REPLAY`` at 0 the model deadlocks after 2,237 states. A lookup for row 0 finds the line filling and decides to merge. The last beat of the fill returns before the merge reaches the write stage, so the MSHR has replayed its followers and is free. The merged request waits for a replay that never comes, and its bag never completes.

The specification must state:

* A merge whose MSHR has completed when the merge reaches the write stage is replayed into the lookup at once.

Modelling choices
-----------------

The following rules were left open by the architecture. The models use them, and the specification must state them.

* The lock entry is freed in the same step as its held requests. Held requests then re-enter the lock check in any order against new requests, keep their hold queue entry until they pass, and are parked again without a new entry if a new lock on the row was inserted meanwhile.
* Dedup followers and merged requests that are replayed do not pass the lock check again. They stay counted in the epoch in which they passed.
* A lock insert flips the epoch. With one lock entry the epoch flipped into is always empty, which the model asserts. With 128 entries a lock inserted while an older epoch is still draining must not flip, and is acknowledged after the next flip has drained. The row protocol model does not reach this case, and the lock pipeline model covers it.
* The dedup check is taken in the same step as the lock check, and the optimizer reads its row in one step, because it reads on its own path under the lock.
* A row patch writes one row in memory that both live versions of the table read. This is the worst case, and it is why the release invalidates every live version.
* The tag-write buffer writes into the tag array only in a cycle in which the lookup stage is empty. When the buffer is full it writes ahead of the lookup, which holds in the lookup stage and reads the tags again. The last beat of a fill waits for buffer space, because it writes the valid tag.
* The pending-read count of a hit starts in the write stage, where the hit is decided, and ends when its last beat is read.
* Victim choice prefers no way over another. With one way the only choices are that way or no allocation.

Not covered
-----------

* Rows of more than one line, more than one set and more than one way. A row is a hit only if every line hits, and that rule is not modelled.
* Two pipes, the second port and cache reads or replays of lines filled by the other pipe.
* In the row protocol model, more than one lock entry, so overlapping epoch drains, which the lock pipeline model covers without the cache and the data. The patch and the optimizer take turns, so neither waits for the other at the lock table, and each locks once per run. Letting them overlap took 318 s.
* The recent-miss filter itself, which is replaced by a free choice at every miss.
* Read errors (SLVERR, DECERR) on a fill and poisoned bags.
* Reorder window, accumulators and pipe input arbitration. Delivery of a beat is a single step.
* The RTL of the lock table itself. ``make formal`` checks ``mrb_rowlock`` at its ports with SymbiYosys for one holder per row, the hold of requests while a row is held, the drain before an acknowledge and progress bounds. One run is bounded from reset, and a second starts from a driven lock, held read and release of one row and reaches the re-entry of the held read and a second grant of the row (Test plan, Formal proofs).
* Livelock over more than one state. The rumur liveness check did not finish on the row protocol model within 5 minutes, so progress is checked only as the absence of a deadlock.
* In the cache pipeline model, memory beats and hit reads may occur several times in one cycle, which allows more behaviour than the data array ports do.
