Mareeba-EMB interface specification
===================================

Mareeba-EMB gathers embedding rows from memory, reduces each bag of rows to
one pooled vector and, in the training variant, applies optimizer updates to
the rows. Software describes tables through registers, places jobs in rings in
memory and rings a doorbell. The engine reads the job, its offset, index and
weight arrays and the table rows through two AXI4 read ports, pools every bag
and sends the vectors out.

The block ships in two variants.

.. list-table::
   :header-rows: 1

   * - Variant
     - Memory ports
     - Pooled vectors and completion records
   * - ``mrb_infer``
     - two AXI4 masters, read channels only
     - AXI4-Stream master
   * - ``mrb_train``
     - two AXI4 masters, read and write channels
     - written to memory

This document specifies everything that can be seen at the ports and in the
registers. Where it says an order is free, a test must accept every order.

Ports
-----

All ports are synchronous to ``clk``. The AXI, APB and stream ports use the
packed structs of ``mrb_pkg`` and are type parameters of the top level.

.. list-table:: mrb_infer ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``
     - in
     - logic
     - 400 MHz clock
   * - ``rst_n``
     - in
     - logic
     - asynchronous reset, active low
   * - ``apb_req``
     - in
     - ``apb_req_t``
     - APB4 request (PADDR 16 bits, PWDATA 32 bits, PSTRB, PPROT, PSEL,
       PENABLE, PWRITE)
   * - ``apb_rsp``
     - out
     - ``apb_rsp_t``
     - APB4 response (PRDATA, PREADY, PSLVERR)
   * - ``irq_done``, ``irq_error``, ``irq_event``
     - out
     - logic
     - level interrupts
   * - ``mem_req[1:0]``
     - out
     - ``axi_rd_req_t``
     - AR channel and RREADY of memory ports 0 and 1
   * - ``mem_rsp[1:0]``
     - in
     - ``axi_rd_rsp_t``
     - ARREADY and R channel of memory ports 0 and 1
   * - ``stream_req``
     - out
     - ``stream_req_t``
     - TDATA (512), TKEEP (64), TLAST, TID (4), TUSER (24), TVALID
   * - ``stream_rsp``
     - in
     - ``stream_rsp_t``
     - TREADY

``mrb_train`` has the same ports without the stream, and its memory ports are
``axi_req_t`` and ``axi_rsp_t`` with all five channels.

The AXI ports have 48-bit addresses, 512-bit data and 8-bit IDs. Every read is
an INCR burst of 64-byte beats (ARSIZE 6) of one to four beats that never
crosses a 4 KiB boundary, with ARCACHE 4'b0011 and ARPROT, ARQOS and ARLOCK
zero. Each port has up to 256 read IDs in use. The bursts of one row,
descriptor or array read share one ID (up to nine bursts, for a 32-beat row
that crosses a 4 KiB boundary), so up to 2,304 bursts can be outstanding on
a port. Read data of different IDs may return in any order and may
interleave. RREADY is low only while the port's four-beat input buffer is
full. The block gives no bound on how long that lasts, because the buffer
drains as fast as the pipe, the cache, the fetch unit and the optimizer take
the beats. The write channels of ``mrb_train`` are specified in the section
on the training variant.

Timed from the rising edge of ``clk`` at its ``clk`` port, the block assumes
the input timing below of the logic that drives it and guarantees the output
timing to the logic that it drives.

.. list-table:: Port timing
   :header-rows: 1

   * - Ports
     - Latest change after the edge
     - Earliest change after the edge
   * - Inputs other than ``clk`` and ``rst_n``
     - 1,000 ps
     - 20 ps
   * - Outputs
     - 1,500 ps
     - 20 ps
   * - ``rst_n``
     - not timed to ``clk`` (see Clocking and reset)
     - not timed to ``clk``

Clocking and reset
------------------

There is one clock. ``rst_n`` is asserted asynchronously and released
synchronously inside the block through a two-stage synchronizer. ``rst_n`` is
also ARESETn of both AXI ports and of the stream and PRESETn of the APB port,
so the memory system, the stream sink and the APB master must be reset
together with the block. An APB access that is open when ``rst_n`` is
asserted ends without a response. Reset discards every job, bag, lock and
outstanding read.

While ``rst_n`` is low, and for the two cycles after it rises, the block drives
ARVALID, AWVALID, WVALID, RREADY, BREADY, TVALID and PREADY low and accepts no
transfer. From the third rising edge after the release every port works. An
APB access that starts in that cycle is served normally, and a doorbell
written then is acted on.

After reset every register holds its reset value, every table is at version 0
with an all-zero descriptor, every queue is disabled, and no interrupt is
asserted. A register resets to 0 unless the register map gives another
value (``ID``, ``HW_CONFIG``, a queue's ``ERR_BAG`` and ``STATUS.idle``).

Registers
---------

The register port is APB4 with 32-bit data and a 16-bit byte address. Only
full-word accesses are supported. Reads complete with zero or one wait state
and return the value the register held in the setup cycle of the transfer.
Write-only registers and reserved bits read as 0, and software writes reserved
bits as 0.
A write to ``COMMIT`` or ``LOCK_CMD`` waits while the engine cannot yet take
the command, and every other write completes with no wait state. An access
whose setup cycle fell in reset takes one wait state more.
The following accesses complete with PSLVERR and have no effect
(a read returns 0): an unmapped address, a write to a read-only register, a
write with PSTRB other than 4'b1111, a table number at or above the number of
tables, and a ``LOCK_CMD`` with op 0 or 3. A ``LOCK_CMD`` lock of a new row
while software holds 32 locks also completes with PSLVERR, and its only effect
is on ``LOCK_STATUS`` (see Row patches).

A block built with fewer queues or tables than 16 and 64 (``HW_CONFIG``
gives the counts) holds no registers for the others. Their register blocks
are unmapped addresses, so a read returns 0 with PSLVERR and a write has no
effect. Their bits of ``DONE_STATUS`` and ``ERR_SUMMARY`` read as 0.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D524231
   * - 0x0004
     - ``HW_CONFIG``
     - RO
     - [0] variant (1 for ``mrb_train``), [15:8] tables, [23:16] queues,
       [31:24] memory ports
   * - 0x0010
     - ``IRQ_STATUS``
     - RO
     - [0] ``DONE_STATUS`` is not zero, [1] ``ERR_SUMMARY`` is not zero,
       [2] ``EVENT_STATUS`` is not zero
   * - 0x0014
     - ``IRQ_MASK``
     - RW
     - [2:0] enables for ``irq_done``, ``irq_error``, ``irq_event``
   * - 0x0018
     - ``EVENT_STATUS``
     - RW1C
     - [0] a retire watermark advanced, [1] commit acknowledged, [2] lock
       acknowledged, [3] release acknowledged
   * - 0x001C
     - ``DONE_STATUS``
     - RW1C
     - [15:0] queue q completed a job
   * - 0x0020
     - ``ERR_SUMMARY``
     - RO
     - [15:0] queue q has a nonzero ``ERR_STATUS``
   * - 0x0100
     - ``STAGE_BASE_LO``
     - RW
     - table base [31:0], bits [5:0] ignored and read back as written
   * - 0x0104
     - ``STAGE_BASE_HI``
     - RW
     - [15:0] table base [47:32]
   * - 0x0108
     - ``STAGE_ROWS``
     - RW
     - number of rows
   * - 0x010C
     - ``STAGE_SHAPE``
     - RW
     - [9:0] dimension, [18:16] format
   * - 0x0110
     - ``STAGE_STRIDE``
     - RW
     - [15:0] row stride in bytes
   * - 0x0114
     - ``STAGE_WRITE``
     - WO
     - [5:0] table; copies the staging registers into its shadow descriptor
   * - 0x0118
     - ``COMMIT``
     - WO
     - [5:0] table; makes its shadow descriptor active
   * - 0x011C
     - ``COMMIT_STATUS``
     - RO
     - [0] DONE, [13:8] table of the last acknowledge
   * - 0x0120
     - ``COMMIT_VERSION``
     - RO
     - version given by the last acknowledge
   * - 0x0140
     - ``LOCK_ROW``
     - RW
     - row for the next lock command
   * - 0x0144
     - ``LOCK_CMD``
     - WO
     - [5:0] table, [9:8] op (1 lock, 2 release)
   * - 0x0148
     - ``LOCK_STATUS``
     - RO
     - [0] LOCK_ACK, [1] RELEASE_ACK, [2] BUSY, [3] LOCK_FULL
   * - 0x0200 + 4i
     - ``COUNTER[i]``
     - RO
     - free-running 32-bit event counters, see below

``irq_done``, ``irq_error`` and ``irq_event`` are the AND of the
``IRQ_STATUS`` bits and ``IRQ_MASK``, registered, and stay asserted while the
condition holds. When a status bit is set and cleared in the same cycle, the
set wins.

.. list-table:: Queue registers, at 0x0400 + 0x40 q for queue q
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``RING_BASE_LO``
     - RW
     - ring base [31:0], bits [6:0] ignored and read back as written
   * - 0x04
     - ``RING_BASE_HI``
     - RW
     - [15:0] ring base [47:32]
   * - 0x08
     - ``RING_SIZE``
     - RW
     - [3:0] log2 of the number of entries, 0 to 12 (larger values read back
       as 12)
   * - 0x0C
     - ``DOORBELL``
     - RW
     - [15:0] producer index
   * - 0x10
     - ``CONSUMER``
     - RO
     - [15:0] consumer index
   * - 0x14
     - ``CONFIG``
     - RW
     - [0] enable, [1] pause, [3:2] priority (3 is the highest), [15:8]
       weight (0 counts as 1), [23:16] cap on bags in flight (0 means 128,
       and the slot rule of Queue scheduling applies as well)
   * - 0x18
     - ``CPL_COUNT``
     - RO
     - jobs completed, wraps
   * - 0x1C
     - ``ERR_STATUS``
     - RW
     - [7:0] error code of the first failed job since the last clear; any
       write clears it with ``ERR_BAG`` and ``ERR_TAG``
   * - 0x20
     - ``ERR_BAG``
     - RO
     - first bad bag of that job, 0xFFFFFFFF if none
   * - 0x24
     - ``ERR_TAG``
     - RO
     - tag of that job
   * - 0x28
     - ``CPL_BASE_LO``
     - RW
     - completion ring base [31:0], bits [5:0] ignored and read back as
       written; present in both variants and used by ``mrb_train`` only
   * - 0x2C
     - ``CPL_BASE_HI``
     - RW
     - [15:0] completion ring base [47:32]
   * - 0x38
     - ``STATUS``
     - RO
     - [0] idle, see Rings

.. list-table:: Table registers, at 0x1000 + 0x20 t for table t
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``VERSION``
     - RO
     - current version
   * - 0x04
     - ``RETIRED``
     - RO
     - retire watermark: every version below it is retired
   * - 0x08 to 0x18
     - ``BASE_LO``, ``BASE_HI``, ``ROWS``, ``SHAPE``, ``STRIDE``
     - RO
     - active descriptor, laid out as the staging registers (``BASE_LO``
       bits [5:0] read as 0)

.. list-table:: Counters
   :header-rows: 1

   * - i
     - Counts
   * - 0
     - bags dispatched
   * - 1
     - row requests issued, the entry reads of gradient segments included
       (counters 5 to 7 leave them out). An index that is out of range under
       the zero or skip policy makes no request.
   * - 2
     - jobs completed
   * - 3, 4
     - read beats received on port 0, port 1
   * - 5
     - rows served from the cache
   * - 6
     - rows fetched from memory
   * - 7
     - requests merged into a row already being fetched
   * - 8
     - requests held by a row lock
   * - 9
     - commits acknowledged
   * - 10
     - stream beats sent
   * - 11
     - clock cycles

Tables
------

The block serves 64 tables. A table descriptor holds the base address, the
number of rows, the dimension, the format and the row stride. Row ``r``
starts at ``base + r * stride``.

.. list-table:: Row formats
   :header-rows: 1

   * - Code
     - Format
     - Element
     - Row bytes before padding
   * - 0
     - FP32
     - binary32
     - 4 dim
   * - 1
     - BF16
     - bfloat16
     - 2 dim
   * - 2
     - FP16
     - binary16
     - 2 dim
   * - 3
     - INT8_RW
     - signed 8-bit
     - dim + 4
   * - 4
     - INT4_RW
     - signed 4-bit
     - dim / 2 + 4

Elements are packed little-endian from byte 0 of the row. In INT4_RW rows
element 2i is bits [3:0] and element 2i+1 is bits [7:4] of byte i. INT8_RW and
INT4_RW rows carry a binary16 scale and then a binary16 bias in the four bytes
that follow the last element. The row is padded to the stride.

A descriptor is valid when the dimension is a multiple of 8 from 8 to 512, the
format code is 0 to 4, and the stride is a multiple of 64 and at least the row
bytes. The number of rows may be zero. Validity is checked for each bag when it
is dispatched, not at commit. A bag dispatched on a descriptor that is not
valid is in error and is carried with dimension 8, whatever the descriptor
holds.

Versions and commit
~~~~~~~~~~~~~~~~~~~

Each table has an active and a shadow descriptor and a 32-bit version. Software
writes the staging registers and ``STAGE_WRITE`` to fill the shadow, then
writes ``COMMIT``. The commit copies the shadow to the active descriptor and
increments the version (modulo 2^32). Within 64 cycles of the ``COMMIT`` write
the commit is acknowledged: ``COMMIT_STATUS.DONE`` is set, ``COMMIT_VERSION``
holds the new version and ``EVENT_STATUS[1]`` is set. A commit never waits
for bags in flight and never stops dispatch on other tables.

Every bag uses exactly one version, the one current when the bag is
dispatched. Every bag dispatched after the acknowledge uses the new version.
Bags dispatched before it finish on their own version. Within one queue the
versions seen by successive bags of one table never decrease. A job whose doorbell is written
after software has seen the acknowledge uses the new version in every bag.

A version is in use while a bag that uses it is in flight. The retire
watermark of a table (``RETIRED``) is the oldest version that is current or in
use, and every version below it is retired. Once a version is retired the
engine reads no more of the memory it described, so software may reuse that
memory. Versions retire in order. Every advance of a watermark sets
``EVENT_STATUS[0]``.

Jobs
----

Rings
~~~~~

Each of the 16 queues has a ring of ``2^RING_SIZE`` job descriptors of 128
bytes at ``RING_BASE``. The producer index (``DOORBELL``) and the consumer index
(``CONSUMER``) are free-running 16-bit counts, and entry ``i`` is at
``RING_BASE + (i mod 2^RING_SIZE) * 128``. Software writes descriptors and then
the new producer index. While a queue is enabled and the indices differ, the
engine reads the descriptor at the consumer index and then advances the
consumer index. An entry below the consumer index may be overwritten. At most
``2^RING_SIZE`` jobs may be pending.

Clearing ``CONFIG.enable`` stops new descriptor reads of the queue. One
descriptor read that the engine had already started can still reach the AR
channel after the write, and it completes and is taken, so ``CONSUMER`` can
advance once after the write. A taken job is loaded and
checked, and a job rejected at its check completes, but no bag of a disabled
queue is dispatched. The running job and the taken job resume when the queue
is enabled again, and bags already dispatched complete. ``RING_BASE`` and
``RING_SIZE`` may be changed only while the queue is disabled and either
``CONSUMER`` equals ``DOORBELL`` or ``STATUS.idle`` reads 1. No descriptor
read is issued or in flight for a queue whose indices are equal.

``STATUS.idle`` is registered. It reads 1 in a cycle when all of the
following held in the cycle before:

- ``CONFIG.enable`` was clear
- the queue had no job pending in that cycle or the one before it (enabled,
  intake not held and ``DOORBELL`` different from the consumer index)
- no descriptor read of the queue had been requested without its job being
  taken
- no bag of the queue was in flight
- ``CONSUMER`` equalled ``CPL_COUNT`` [15:0], so every job taken from the
  ring had completed

Once the bit reads 1, it stays 1 until the queue is enabled again, because
only a pending job starts a descriptor read and a disabled queue has none.
Writes to ``DOORBELL`` and to the ring registers do not clear it. A queue
that is disabled in the middle of a job, or while a descriptor read is in
flight, stays busy until it is enabled again, because its running job and its
taken job only resume then. A taken job that is rejected at its check
completes and does not keep the queue busy. In
``mrb_train`` a job counts as completed when its record's B response has
arrived.

Jobs of one queue run in ring order. Within a queue the next job's bags are
dispatched after every bag of the previous job. Pausing a queue stops the
dispatch of its bags and takes effect at the next dispatch decision. Jobs
already dispatched continue.

Queue scheduling
~~~~~~~~~~~~~~~~

The engine dispatches at most one bag per cycle. A bag is in flight from its
dispatch until the last beat of its vector has left the block (its stream
handshake in ``mrb_infer``, its intake by the write port in ``mrb_train``),
and a gradient segment until the optimizer has taken its gradient. A queue is
eligible at a decision when it is enabled, not paused, below its cap on bags
in flight and allowed a slot (below), and its next bag is formed (its offsets
read). A queue is not eligible at the decision that follows its own grant, so
one queue gets at most one bag every second cycle. Only eligible queues are
picked. Between priority levels the choice is strict. A level is served only
when no higher level can be served at that decision, and a level can be served
when one of its eligible queues holds credit or when it is refilled at that
decision. A level that waits for a queue in credit (below) cannot be served,
and the levels under it are served during the wait. The scheduler therefore
idles only while every level that has an eligible queue waits, and a lower
level gets bags whenever every higher-level queue is waiting for its next bag
to be formed.

Within one level the choice is deficit round robin charged by rows. Every
queue holds a credit in rows. The eligible queues of the level whose credit is
positive are served in round-robin order, and each grant charges the bag's row
count (1 for an empty bag). The charge saturates at 131,071 rows, which only a
gradient segment can exceed. A charge can take the credit below zero, and the
deficit is carried into the next round.

When no eligible queue of the level holds credit, the level is refilled. The
refill waits only for a queue that is enabled, not paused, below its cap, has
work left and holds credit. Such a queue has its next bag late or is not
allowed a slot, and the level waits for it for at most 64 cycles and is then
refilled without it. The wait is counted in cycles for each level separately, also while no slot is free. When a grant to a lower level has not
been taken by the end of the wait, the refill comes at the next decision. A paused
queue, a queue at its cap and a queue without work never delay the refill,
whatever their credit. A refill sets the credit of every enabled and unpaused
queue of the level to the smaller of its credit plus its quantum and its
limit, which also lowers a credit above the limit. The decision that refills
a level dispatches no bag.

.. list-table:: Credit rules
   :header-rows: 1

   * - Quantity
     - Value
   * - quantum ``Q``
     - ``32 * w`` rows, where ``w`` is the queue's weight (0 counts as 1)
   * - limit at a refill, queue with work left
     - ``2 * Q``
   * - limit at a refill, queue without work
     - ``Q``
   * - largest charge
     - 131,071 rows
   * - wait for a queue in credit whose next bag is late or that is not
       allowed a slot
     - at most 64 cycles

A queue has work left while it has a bag formed, a job pending in its ring or
bags in flight. A queue without work keeps its credit until the level's next
refill, so a queue whose next bag is late does not lose its turn. It can take
up to ``2 * Q`` rows when it returns before that refill, and at most ``Q``
after it. A grant withdrawn because its job stopped gives its charge back. When
the level is refilled in the same cycle, the charge is returned first and the
limit applies to the sum. Pausing, resuming or reweighting a queue takes
effect at the next decision and does not change the credit of the other
queues. A paused queue keeps its credit, and a reweighted queue keeps its
credit until its next refill.

The wait keeps the weighted shares of queues whose offers have gaps, and its
cost falls on the queues of the level that are out of credit. Beside a queue
of large weight that holds credit and offers a bag only every few hundred
cycles, every other queue of the level gets its quantum and then waits 64
cycles in each round. A queue of weight 1 with one-row bags then gets 32 rows
in about 128 cycles, and the levels below are served during the waits.

The rows that a queue gets over a short window are bounded. Take an interval
that begins after the level's first refill since its weights last changed, and
in which no higher level is eligible and every queue of the level always has its
next bag formed, is below its cap and is allowed a slot. If the level
dispatches ``R`` rows in the interval, queue ``i`` dispatches ``R_i`` rows with

.. code-block:: text

   | R_i - (w_i / W) * R |  <  3 * Q_i + B_i + (w_i / W) * sum_j B_j

where ``W`` is the sum of the weights of the level and ``B_j`` is the largest
charge of queue ``j`` so far. Rows are counted as charged, so a gradient
segment of more than 131,071 entries counts as 131,071 rows, and a gradient
queue with such segments can take more entries than its weight gives it. The
bound follows because every queue of the level is refilled the same number of
times in the interval, and the credit of queue ``i`` stays above ``-B_i`` and
at most ``2 * Q_i`` (at most ``Q_i`` after the interval's first refill).

The engine has 128 accumulator slots, 64 in the pipe of each memory port. A
bag takes a slot of either pipe at its dispatch and holds it until its vector
has left, and the slots of one queue return in dispatch order. One slot is
kept free for every queue that has no bag in flight, whether the queue is
enabled, paused or disabled. A queue with no bag in flight is therefore always
allowed a slot. A queue with bags in flight is allowed one only while more
slots are free than there are other queues with no bag in flight, where a bag
counts as in flight from its dispatch. A queue thus holds at most ``128 - n``
bags, where ``n`` is the number of other queues with no bag in flight (113
bags for a queue that runs alone), and never more than its cap. Bags that
wait for a locked row keep their slots, and the kept slots let the other
queues dispatch and complete their bags meanwhile (see Row patches).

Job descriptor
~~~~~~~~~~~~~~

.. list-table:: Job descriptor, 128 bytes, little-endian
   :header-rows: 1

   * - Byte
     - Field
     - Description
   * - 0
     - ``ctrl``
     - [3:0] op (1 lookup, 2 gradient), [5:4] pool (0 SUM, 1 MEAN, 2 MAX,
       3 WSUM), [6] order (0 arrival, 1 deterministic), [9:8] index range
       policy (0 zero, 1 skip, 2 abort), [10] 64-bit indices, [11] 64-bit
       offsets, [13:12] output format (0 FP32, 1 BF16, 2 FP16), [14]
       optimizer (0 SGD, 1 row-wise Adagrad), [21:16] table
   * - 4
     - ``num_bags``
     - number of bags, 0 to 2^20
   * - 8
     - ``tag``
     - returned in the completion record
   * - 16
     - ``offsets``
     - address of the offsets array
   * - 24
     - ``indices``
     - address of the index array
   * - 32
     - ``weights``
     - address of the weight array (WSUM and gradient jobs)
   * - 40
     - ``output``
     - address of the output array (``mrb_train``)
   * - 48, 52, 56
     - ``lr``, ``eps``, ``seed``
     - learning rate and epsilon (binary32) and rounding seed of a gradient
       job
   * - 64
     - ``grads``
     - address of the gradient array (gradient job)
   * - 72
     - ``rows``
     - address of the segment row array (gradient job)
   * - 80
     - ``state``
     - address of the Adagrad state array (gradient job)

Addresses are 64-bit fields of which bits [47:0] are used. Unused fields are
ignored. Arrays need no alignment beyond their element size.

Bags
~~~~

Jobs are in CSR form. The offsets array holds ``num_bags + 1`` unsigned
entries of 32 or 64 bits. Bag ``b`` holds the index positions ``offsets[b]``
to ``offsets[b+1] - 1``. The first entry need not be zero. The index array holds
signed 32-bit or 64-bit row numbers, and the weight array one binary32 weight
per index position. A bag holds 0 to 65,535 indices.

An index is out of range when it is negative or not below the number of rows
of the version the bag uses. The job's policy decides what happens.

.. list-table:: Index range policies
   :header-rows: 1

   * - Policy
     - Effect
   * - zero
     - the row counts as a row of value +0.0
   * - skip
     - the row does not count
   * - abort
     - the bag is in error, the job stops with ``INDEX_RANGE``

Pooling and arithmetic
~~~~~~~~~~~~~~~~~~~~~~

Every row is converted to binary32. FP32 is taken as it is, BF16 is shifted
into the upper half, and FP16 converts exactly. An INT8_RW or INT4_RW element
``q`` becomes ``q * scale + bias`` with scale and bias converted to binary32.
The product is exact, so only the addition rounds.

.. list-table:: Pooling modes
   :header-rows: 1

   * - Mode
     - Result per element
   * - SUM
     - sum of the rows
   * - MEAN
     - sum of the rows times the binary32 reciprocal of the number of rows
       counted
   * - MAX
     - IEEE maximum of the rows
   * - WSUM
     - sum of ``weight * row``

All arithmetic is IEEE 754 binary32 with round to nearest even and gradual
underflow. Every NaN in a result is the quiet NaN 0x7FC00000, also one taken
from a lone row. MAX propagates NaN
and takes +0.0 over -0.0. WSUM rounds the product and then adds it. MEAN
computes the reciprocal of the count rounded to binary32, then the product
rounded to binary32. Rows of value +0.0 from the zero policy count as rows,
and under WSUM they contribute +0.0 whatever their weight. A bag with no row
counted gives +0.0 in every element in every mode.

In deterministic order the rows of a bag are combined strictly in index
order, starting from the value of the first row: ``((x0 + x1) + x2) + ...``.
The result matches the reference model bit for bit. In arrival order the rows
are combined in the order their data returns, and each element is within
``(P + 1) * 2^-24 * sum |x_i|`` of the exact sum, where P is the number of rows
of the bag. A partial sum in some order can overflow, so an element may also
be +infinity where its positive terms, each grown by the factor
``1 + (P + 1) * 2^-24``, add up to more than the largest binary32 value. The
same holds for the negative terms and -infinity, and where both hold the
element may also be NaN. MAX is exact in either order.

The output format converts each element with round to nearest even. FP16
overflows to infinity and keeps subnormals. NaN becomes 0x7FC0 in BF16 and
0x7E00 in FP16.

Output stream (mrb_infer)
-------------------------

Each bag produces one vector and each job one completion record after its
last vector. A vector is a packet of ``ceil(dim * w / 64)`` beats, where w is 4
bytes for FP32 and 2 for BF16 and FP16 output. The vector of a bag on a
descriptor that is not valid has 8 elements, so it is one beat with TKEEP
covering 32 bytes (FP32) or 16 bytes (BF16, FP16). Element i is in bytes
``w*i`` to ``w*i + w - 1`` of the packet. TKEEP is all ones except on the last beat, where
it covers the valid bytes. A completion record is a packet of one beat with
TKEEP all ones. TLAST marks the last beat of every packet.

.. list-table:: Stream sideband
   :header-rows: 1

   * - Signal
     - Bits
     - Meaning
   * - TID
     - [3:0]
     - queue
   * - TUSER
     - [0]
     - kind: 0 vector, 1 completion record
   * - TUSER
     - [1]
     - error: the bag is in error (vector), the job failed (record)
   * - TUSER
     - [21:2]
     - bag index within its job (vector), 0 (record)
   * - TUSER
     - [23:22]
     - 0

The data of a vector marked in error is undefined.

Packets are never interleaved. Within one queue the packets leave in dispatch
order: the vectors of a job in bag order, then its record, then the next job.
The order between queues is free.

Completion record
~~~~~~~~~~~~~~~~~

.. list-table:: Completion record, 64 bytes, little-endian
   :header-rows: 1

   * - Byte
     - Field
     - Description
   * - 0
     - ``tag``
     - the job's tag
   * - 4
     - ``error``
     - error code, 0 for success
   * - 5
     - ``queue``
     - bits [7:4]
   * - 6
     - ``op``
     - bits [3:0]
   * - 8
     - ``ring_index``
     - consumer index at which the descriptor was read
   * - 12
     - ``first_bad_bag``
     - lowest bag index in error, 0xFFFFFFFF if none
   * - 16
     - ``bags_done``
     - number of vectors output for the job
   * - 20
     - ``version``
     - table version used by the job's first bag, 0 when the job dispatches
       no bag

Other bytes and bits are zero. When the record of a job is accepted,
``CPL_COUNT`` of its queue increments and ``DONE_STATUS`` bit q is set. A
failed job also records its error, first bad bag and tag in ``ERR_STATUS``,
``ERR_BAG`` and ``ERR_TAG`` unless an earlier error is still held there. A
register read whose setup cycle is two or more cycles after the record's
stream handshake sees these updates.

Errors
------

No error needs a reset. Each failed job reports one error code and the lowest
bad bag.

.. list-table:: Error codes
   :header-rows: 1

   * - Code
     - Name
     - Cause and effect
   * - 0x01
     - ``DESC_READ``
     - error response reading the job descriptor; no bag is dispatched, and
       the record's tag, op and first bad bag are undefined
   * - 0x02
     - ``OFFSET_READ``
     - error response reading offsets; dispatch stops, the first bag not
       dispatched is reported
   * - 0x03
     - ``INDEX_READ``
     - error response reading indices; the bag is in error, dispatch stops
   * - 0x04
     - ``WEIGHT_READ``
     - error response reading weights; the bag is in error, dispatch stops
   * - 0x05
     - ``ROW_READ``
     - SLVERR or DECERR on a row read; the bag is in error, the job continues
   * - 0x06
     - ``INDEX_RANGE``
     - out-of-range index under the abort policy; the bag is in error,
       dispatch stops
   * - 0x07
     - ``BAD_DESC``
     - job descriptor field out of range (op, table, bag count, policy,
       output format; no bag is dispatched and the first bad bag is
       undefined), or a bag's table descriptor is not valid (that bag is
       output in error as a vector of 8 elements, dispatch stops); a bag
       whose descriptor is not valid reports this code even where the
       commit also changed the dimension
   * - 0x08
     - ``SHAPE_CHANGE``
     - a commit changed the table's dimension during the job; the first bag
       on the new dimension is output in error with the new dimension,
       dispatch stops
   * - 0x09
     - ``BAD_OFFSETS``
     - a bag's end is below its start or it holds more than 65,535 indices;
       that bag is not dispatched, dispatch stops
   * - 0x0A
     - ``OPTIM_MEM``
     - error response on an optimizer read or write (``mrb_train``)
   * - 0x0B
     - ``OUT_WRITE``
     - error response on an output write (``mrb_train``)

When dispatch stops, bags dispatched before the stop complete. Those ahead
of the bad bag are output normally. Each bag after it that was already
dispatched is output either in error or, when all its rows had been issued
before the stop, normally with its correct vector. How many such bags there
are and which are in error depends on timing. A job with several errors reports the error found by the engine's
descriptor, offset and index checks if any, otherwise ``ROW_READ``, and always
the lowest bad bag.

Row patches
-----------

Software updates single rows in place under a row lock. A row patch is this
sequence:

1. Write ``LOCK_ROW`` and write ``LOCK_CMD`` with op 1 and the table.
2. Wait for ``LOCK_STATUS.LOCK_ACK``.
3. Write the row in memory.
4. Write ``LOCK_CMD`` with op 2 and the same table and row.
5. Wait for ``LOCK_STATUS.RELEASE_ACK``.

Between the lock acknowledge and the release acknowledge the engine does not
read the row. Every row read that a bag starts after the release acknowledge
returns the new contents. A bag that reads the row across the patch may see
the old row or the new one, but every row read returns one of them whole. The
lock applies to the row in every version of the table. Lookups of other rows
continue. A bag that needs the locked row waits, and so do the later bags of
its queue, because a queue's vectors leave in dispatch order and a queue with
bags in flight gets only the slots that are not kept for other queues. Bags
of other queues that do not need the row are dispatched and complete while
the lock is held. An optimizer update of a row (``mrb_train``) holds gathers
of that row back in the same way.

Software has one lock command in progress at a time. The ``LOCK_CMD`` write
that starts a command clears ``LOCK_ACK`` and ``RELEASE_ACK`` and sets
``BUSY``. The command's acknowledge sets ``LOCK_ACK`` or ``RELEASE_ACK`` and
clears ``BUSY``, so a ``LOCK_STATUS`` read that follows the write never shows
the acknowledge of an earlier command. A ``LOCK_CMD`` written while ``BUSY``
is set waits, and with it the APB transfer, until the command in progress has
been acknowledged, and is then taken. A release written before its lock is
acknowledged therefore releases the lock once it has been granted.

A lock of a row that software has already locked is acknowledged at once,
also while software holds 32 locks, because it takes no lock entry. Its
``LOCK_CMD`` write never waits for a release. A
release of a row that software has not locked is acknowledged at once. In
``mrb_train`` a lock of a row that the optimizer is updating is acknowledged
after that update has released it.

Software holds up to 32 locks. A lock counts from the ``LOCK_CMD`` write
that takes it until its release acknowledge. It stops counting no later than
the cycle in which ``RELEASE_ACK`` is set, whether or not reads that it held
back are still to be checked again. A ``LOCK_CMD`` write that follows a ``LOCK_STATUS``
read showing ``RELEASE_ACK`` therefore never finds the released lock counted.
A lock of a row that software has not locked, written while software holds 32
locks, is refused. Its ``LOCK_CMD`` write completes with PSLVERR, without
waiting for a release, and takes no lock. The refused write sets ``LOCK_FULL``, clears ``LOCK_ACK`` and
``RELEASE_ACK``, and leaves ``BUSY`` clear. The next ``LOCK_CMD`` write that
is taken clears ``LOCK_FULL``, and software can retry the lock after any
release acknowledge. A release command never waits for a lock entry. In
``mrb_train`` the optimizer has a share of 96 locks of its own, so an
optimizer update never makes a software lock or release wait for an entry and
never makes a software lock be refused.

The row protocol was model-checked before its RTL was written (see the
document Protocol models). The models settled these rules, which hold at the
ports:

* A lock is acknowledged only after every row read that passed the lock check
  before the lock was inserted has delivered its last beat. A lock inserted
  while an earlier lock is still draining is acknowledged after the next
  drain.
* A bag whose read of a locked row is held issues at most eleven further rows,
  which were already on their way to the lock check, and then none until
  every held read of it has resumed. Reads of rows that are not locked are
  never stalled by the reads that locks hold, at any number of held reads.
* A held read is checked again after the release acknowledge of its lock,
  before more than 769 other held reads of the same memory port have been
  checked again. Held reads of one port are checked again in the order of
  the release acknowledges of their locks, and a held read that meets a lock
  again is held by that lock. A row that is locked again and again therefore
  delays the held reads of other rows by at most that many reads.
* After the release, held reads resume in any order relative to new reads of
  other rows.
* A row read that is served from a fill in flight, or merged into one, sees
  the data of that fill, which started before the lock acknowledge.
* A cache line with reads pending is never evicted, and a line whose fill is
  overtaken by an invalidation is never installed.

Ordering
--------

.. list-table:: Requests that meet on one address or resource
   :header-rows: 1

   * - Requests
     - Outcome
   * - commit and bag dispatch on one table
     - a bag uses the version current at its dispatch; every bag dispatched
       after the acknowledge uses the new version
   * - two commits on one table
     - versions are given in commit order
   * - row patch and gathers of that row
     - reads started before the lock acknowledge see the old row, reads
       started after the release acknowledge see the new row, no read sees
       part of each
   * - optimizer update and gathers of that row (``mrb_train``)
     - as a row patch, with the optimizer's acknowledge in place of the
       release acknowledge
   * - bags of one queue on the output
     - dispatch order, then the record
   * - bags of different queues on the output
     - free
   * - rows of one bag in arrival order
     - free, within the error bound
   * - job record and the job's vectors
     - the record follows the job's last vector
   * - reads of a row by two bags in flight
     - the row may be fetched once and served to both

Limits
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Limit
   * - tables
     - 64
   * - queues
     - 16
   * - bags per job
     - 2^20
   * - indices per bag
     - 65,535
   * - dimension
     - 8 to 512, a multiple of 8
   * - rows per table
     - 2^32 - 1
   * - ring entries
     - 2^12 per queue
   * - bags in flight
     - 64 per memory port, and per queue as given in Queue scheduling
   * - row locks
     - 128, of which 32 are for software and 96 for the optimizer

Training variant
----------------

``mrb_train`` runs lookup jobs as ``mrb_infer`` does but writes their vectors
and completion records to memory, and it runs gradient jobs (op 2) that update
table rows in place. Everything in the sections above holds for it unless this
section says otherwise.

Write channels
~~~~~~~~~~~~~~

Every write is an INCR burst of one to four 64-byte beats (AWSIZE 6) that
never crosses a 4 KiB boundary, with AWCACHE 4'b0011 and AWPROT, AWQOS and
AWLOCK zero. Each port has up to 64 writes outstanding, each with its own ID.
The W beats of the bursts follow in AW order, WLAST marks the last beat of
each burst, and WSTRB enables exactly the bytes that the engine writes. A
burst's W beats are offered only once the whole burst is held inside the
block, so WVALID does not wait on any read. BREADY is high whenever the port
works. B responses of different IDs may return in any order.

The engine writes four kinds of data, and each port arbitrates round robin
between them: pooled vectors, completion records, optimizer rows and
optimizer state. A vector and a row update go out on the port of the pipe
that pooled them, and a record on port 0.

Output arrays
~~~~~~~~~~~~~

A lookup job writes vector b to ``output + b * S``. S is the vector size of
the job's first bag (its dimension times 4 bytes for FP32 output, times 2
for BF16 and FP16) rounded up to 64 bytes, and ``output`` must be 64-byte
aligned (bits [5:0] are ignored). The bytes from the end of a vector to the
end of its S bytes are not written. A vector on a descriptor that is not
valid has 8 elements, so at most its first 32 bytes (FP32) or 16 bytes (BF16,
FP16) are written. The vector of a bag stopped by ``SHAPE_CHANGE`` has the
new dimension, so it runs past its S bytes when that dimension is larger, and
the array of a job that can meet a dimension commit must be sized for the
larger dimension. Vectors of one job are written in any order. The memory of
a vector in error is undefined after the job.

Completion rings
~~~~~~~~~~~~~~~~

Each queue has a completion ring with as many 64-byte entries as its job ring
(``2^RING_SIZE``), at ``CPL_BASE``. The record of the job read at ring index i
is written to ``CPL_BASE + (i mod 2^RING_SIZE) * 64``, in the layout of the
completion record, after every output write of the job has its B response
(for a gradient job, after its last row update has completed). Records of
one queue are written in job order, and the record of a job is written only
after the previous record of its queue has its B response. When the
record's own B response arrives, ``CPL_PRODUCER`` and ``CPL_COUNT`` increment
and ``DONE_STATUS`` bit q is set, at most 16 cycles after the B handshake, so
software that sees ``CPL_PRODUCER`` reach a value can read every record below
it.

.. list-table:: Completion ring registers, in the queue register block
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x30
     - ``CPL_PRODUCER``
     - RO
     - [15:0] records written, free-running
   * - 0x34
     - ``CPL_CONSUMER``
     - RW
     - [15:0] records consumed by software, free-running

Software advances ``CPL_CONSUMER`` after it has read records. The engine
reads a job from the job ring only while ``CONSUMER - CPL_CONSUMER`` (modulo
2^16) is below ``2^RING_SIZE``, so every job taken has a free completion
entry. A full completion ring therefore stops the queue's job intake, never a
write, and no record is dropped. Other queues are not affected. In
``mrb_infer`` these two registers read as 0 and writes are ignored.

Write errors
~~~~~~~~~~~~

An SLVERR or DECERR response on an output write puts the job in error with
``OUT_WRITE`` and the lowest bag whose write failed. The other vectors of the
job are written normally and the record follows as usual. An error response
on a record write still advances ``CPL_PRODUCER`` and ``CPL_COUNT``. The
queue's ``ERR_STATUS`` then takes the job's own error and bad bag if the job
failed, and otherwise ``OUT_WRITE`` with ``ERR_BAG`` 0xFFFFFFFF, with the
job's tag in both cases (unless an earlier error is held). The entry's memory is then
undefined. When a job has several errors, the code is chosen in this order:
the descriptor, offset and index checks, then ``ROW_READ``, then
``OPTIM_MEM``, then ``OUT_WRITE``. The bad bag reported is always the lowest
bag in error.

Gradient jobs
~~~~~~~~~~~~~

The driver groups the uses of each row of a forward batch into segments, in
CSR form. A gradient job uses the descriptor fields as follows.

.. list-table:: Gradient job fields
   :header-rows: 1

   * - Field
     - Meaning
   * - ``num_bags``
     - number of segments
   * - ``offsets``
     - ``num_bags + 1`` entries over the entry arrays (32 or 64 bits by
       ctrl bit 11)
   * - ``indices``
     - entry k names the forward bag whose gradient vector it uses (32 or
       64 bits by ctrl bit 10, of which the low 32 bits are used; entries
       are not range checked)
   * - ``weights``
     - entry k's binary32 weight (1, the WSUM weight, or 1/n for MEAN)
   * - ``rows``
     - segment s updates row ``rows[s]`` of the table (signed, the width
       of the indices)
   * - ``grads``
     - gradient vector b is ``dim`` binary32 values at ``grads + b * S``,
       with S = 4 dim rounded up to 64 bytes; ``grads`` must be 64-byte
       aligned (bits [5:0] are ignored)
   * - ``state``
     - row-wise Adagrad keeps one binary32 word per row at
       ``state + 4 * row``
   * - ``lr``, ``eps``, ``seed``
     - learning rate, epsilon and rounding seed
   * - ctrl
     - optimizer (bit 14), index range policy and the index and offset
       widths are used; order and output format are ignored; pool is
       ignored except that MAX is rejected

A segment may hold up to 2^36 - 1 entries, so every row of a batch is one
segment and gets exactly one update. The gradient ``g`` of segment s is the
WSUM of its entries in entry order, whatever the pool field says, bit for
bit as a deterministic-order WSUM bag gives it before output conversion. Gradient vectors are read straight from
memory on every use, never from the cache. Segment s counts as bag s for
error reports, and ``bags_done`` in the record is the number of segments.

Row ``rows[s]`` is checked against the row count of the version that segment
s uses. A row that is out of range is never locked, read or written. Under
the skip and zero policies the segment is skipped, and under abort the job
stops with ``INDEX_RANGE`` and segment s is its bad bag. A gradient job with
pool MAX completes with ``BAD_DESC``, dispatches no segment and updates no
row. A gradient job whose first segment sees an INT8_RW or INT4_RW table
dispatches that segment only, as its bad bag (``bags_done`` 1), and completes
with ``BAD_DESC`` without updating a row. A commit that changes the dimension
or the format of the table during the job stops it with ``SHAPE_CHANGE``, and
the first segment on the new descriptor is its bad bag. An error response on
a gradient vector read puts the segment in error with ``ROW_READ``. Its row is
not updated and the job goes on.

When a gradient job stops (abort, ``SHAPE_CHANGE`` or an offset, index or
weight read error), the segments ahead of the bad one are updated normally
and the bad one is never written. Each segment after it that was already
dispatched is either updated normally or left untouched, depending on
timing, and a segment in error is never written. ``bags_done`` is the number
of segments dispatched, as it is the number of bags dispatched for a lookup
job.

Row updates
~~~~~~~~~~~

Each segment's row is updated in these steps:

1. The row is locked as a row patch locks it, and the lock waits until every
   row read issued before it has delivered its data.
2. The row's data bytes at ``base + row * stride`` are read and, for
   Adagrad, the state word.
3. The new row and state are computed as below.
4. The row's data bytes (never its padding) and the state word are written.
5. Once both writes have their B responses, the row's cache lines of every
   version are dropped and the lock is released.

A host row lock and an optimizer update of one row exclude each other. Locks
of one row are granted in the order in which they are placed, host or
optimizer, and at most one lock is placed per cycle. A host lock is placed
when its command is accepted. The optimizer places at most one lock of a row
at a time. An update whose row an earlier update of the optimizer has
locked, or waits to lock, waits in the optimizer until that earlier update
has released the row, and its lock is placed after that release. Other
updates place their locks once the optimizer holds fewer than 96 locks, in
any order between rows, so an update that waits for a locked row never
holds back the locks of other rows. A host lock can therefore be placed
ahead of an earlier update of the row that is still waiting in the
optimizer. The one that locks second is granted after the first releases,
and it sees the first one's whole write. A row read that a lock holds back
is issued before any later lock of that row is acknowledged, so a row that
is locked again and again never holds a gather back for more than one lock.
Two updates of one row are applied one after the other, and the second
reads the first one's result. Within one queue they follow segment order.
Between queues the order is free. Every gather that starts after a gradient
job's record has been written sees each updated row whole. A gather that
overlaps an update sees the old row or the new one, never a mix. The version
of a gradient job does not retire while one of its rows is between lock and
write.

The optimizer frees the buffer space of each segment once that segment is
done, in any order, so a segment whose row waits for a lock holds only its
own space, and segments of rows that are not locked complete while the lock
is held. At most 128 rows are in progress at once. The gradient buffer
holds 128 units of 256 bytes, and the row buffer of each port 64 units. A
segment of dimension ``dim`` takes ``ceil(dim / 64)`` units of the gradient
buffer and ``ceil(b / 256)`` units of its port's row buffer, where ``b`` is
the row's data bytes. A segment that finds the optimizer's rows or
either buffer full waits in its slot until space is freed, and lookups are
dispatched and complete meanwhile.

A segment is in the optimizer from the time it leaves its slot until its
row has been finished or skipped. Part of the optimizer is kept for the
queues that have no segment in the optimizer, as the slots are kept for
queues with no bag in flight. A queue with no segment in the optimizer sends
a segment whenever it fits. A queue with segments in the optimizer sends
another only if, after it, at least as many rows stay free as there are
other queues with no segment in the optimizer and, while there is any such queue, the
gradient buffer and the segment's row buffer each keep the space of an FP32
segment of dimension 512 free (8 units, or the whole buffer where it is
smaller). A queue whose segments wait for a locked row therefore takes at
most one segment's space out of the kept part. Gradient jobs of other
queues that need no locked row are sent and complete while the segments of
one queue wait, at every shape, and while those of several queues wait as
long as the first waiting segment of each waiting queue and the next
segment of the other queue fit in the kept space together. At most 128 rows
minus the number of other queues with no segment in the optimizer are then
in progress for one queue.

.. list-table:: Errors in row updates
   :header-rows: 1

   * - Event
     - Effect on memory
     - Report
   * - error response on the row read or the state read
     - nothing of the row or state is written
     - ``OPTIM_MEM``, the segment is the bad bag
   * - error response on the row write or the state write
     - each byte of the row and of the state word holds its old or its new
       value
     - ``OPTIM_MEM``, the segment is the bad bag

In every case the row is unlocked and the job goes on.

Optimizer arithmetic
~~~~~~~~~~~~~~~~~~~~

Every operation is binary32 with round to nearest even and gradual underflow,
and a NaN result is the canonical quiet NaN 0x7FC00000. Here ``⊕``, ``⊖``,
``⊗`` and ``⊘`` are the rounded operations, ``g_i`` is element i of the
segment's gradient and ``w_i`` is element i of the row converted to binary32
(exactly, as for gathers). The learning rate ``lr`` and epsilon ``eps`` come
from the descriptor.

SGD computes, for every element, ``u_i = lr ⊗ g_i`` and ``w'_i = w_i ⊖ u_i``.

Row-wise Adagrad computes, with ``G`` the row's state word:

1. ``q_i = g_i ⊗ g_i`` for every element.
2. The elements are taken in blocks of 16 (elements 16k to 16k+15; a last
   block of 8 is padded with +0). Each block is summed as a balanced tree:
   neighbours first (``q0 ⊕ q1``, ``q2 ⊕ q3`` and so on), then neighbouring
   pairs, down to one block sum ``b_k``.
3. ``S = b_0``, then ``S = S ⊕ b_k`` for k = 1, 2 and so on in order.
4. ``m = S ⊗ R``, where R is 1/dim rounded to binary32.
5. ``G' = G ⊕ m``, ``d = sqrt(G')`` correctly rounded, ``e = d ⊕ eps`` and
   ``f = lr ⊘ e`` correctly rounded.
6. ``u_i = f ⊗ g_i`` and ``w'_i = w_i ⊖ u_i`` for every element.

``G'`` is written as the new state word. SGD neither reads nor writes the
state word. The new row element is ``w'_i`` as
it is for FP32 rows, rounded to nearest even for FP16 rows (overflow gives
infinity, a NaN gives 0x7E00), and rounded stochastically for BF16 rows. For
the stochastic rounding, a NaN gives 0x7FC0. Otherwise, with x the 32 bits of
``w'_i`` and r a 16-bit random number, the sum ``x[30:0] + r`` is formed and
the result is the sign ``x[31]`` followed by bits [30:16] of that sum. The
expected value of the result is then ``w'_i``, so updates smaller than the
last place of a BF16 row still move it on average.

The random number of element i of row ``row`` is made from the job seed by a
32-bit Galois LFSR, so that it does not depend on timing:

1. ``h = seed ^ (row * 0x9E3779B9) ^ (i * 0x85EBCA6B)``, the products taken
   modulo 2^32 and ``row`` being the low 32 bits of the row number.
2. If h is 0 it is replaced by 1.
3. Sixteen steps of ``h = (h >> 1) ^ (h[0] ? 0x80200003 : 0)``.
4. r is ``h[15:0]``.

Ordering in the training variant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Requests that meet on one address (``mrb_train``)
   :header-rows: 1

   * - Requests
     - Outcome
   * - a record and the vectors it reports
     - every vector write of the job has its B response before the record
       is written
   * - output writes of two jobs to overlapping memory
     - free, unless the second job's doorbell is written after software has
       seen the first job's record, in which case the second job's writes
       land last
   * - an output write and a later job that reads that memory
     - the later job reads the written data if its doorbell is written after
       software has seen the writing job's record; otherwise free
   * - an optimizer update and gathers of that row
     - as a row patch, with the gradient job's record in place of the
       release acknowledge
   * - a row patch and an optimizer update of one row
     - one after the other, each seeing the other's whole write
   * - two updates of one row
     - one after the other, in segment order within a queue

Reset in the training variant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_n`` is ARESETn of the write channels too, so the memory must drop
writes in flight with the block. A reset discards every row update in
progress. The bytes of a row or state word whose write was cut by the reset
hold their old or their new value, and the memory of output vectors and
records in flight is undefined. No record of a job cut by the reset is
written after the reset. Job intake resumes from the reset state of every
register, as for ``mrb_infer``.
