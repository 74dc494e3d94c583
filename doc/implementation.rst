Implementation
==============

The block is implemented with the stock OpenROAD flow on the ASAP7 platform,
at one clock of 400 MHz. Synthesis and layout read one flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``).
``make synth`` maps and times the design at full size. The full design is far
larger than one layout run can hold, so ``make pnr`` lays it out unit by unit
at reduced sizes.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2,500 ps
   * - Input and output delay, maximum
     - 1,000 ps (40% of the period) on every port but ``clk``
   * - Input and output delay, minimum
     - 125 ps (5% of the period) on every port but ``clk``
   * - Corners
     - WC (slow libraries) and BC (fast libraries), each checked for setup
       and hold

The one timing exception is a false path to the asynchronous reset pins of
the registers. The reset net has no buffers until placement, so synthesis and
the flow's repair steps leave recovery and removal out. The layout report
removes the exception and times recovery and removal on the routed reset tree
at both corners.

Macros
------

The RAM wrappers place every array of more than 4,096 bits on the platform's
macros. ``mrb_ram_sp`` uses ``fakeram7_128x64`` and ``fakeram7_256x256``
(single port, no write mask), and ``mrb_ram_1r1w`` uses ``fakeregfile_32x46``,
``fakeregfile_64x64`` and ``fakeregfile_128x64`` (one read and one write
port). Each macro has a halo of 2 µm (``MACRO_PLACE_HALO``), and the
platform's default power grid connects the macro power pins on M4 to the M5
stripes. ``GDS_ALLOW_EMPTY`` accepts the macros, which have no layout in the
platform's GDS files. The simulation models of the macros are in
``dv/models/``.

Layout sizes
------------

``make pnr UNIT=name`` elaborates the unit with ``Cfg = MrbLayoutCfg`` from
``mrb_pkg``, passed as a top-level parameter, and runs the flow through
floorplan, placement, clock tree, routing and the final report.
``make pnr-size UNIT=name`` stops after synthesis and prints the cell count.
Without ``UNIT``, ``make pnr`` lays out every unit of ``VARIANT`` in turn.

.. list-table::
   :header-rows: 1

   * - Field
     - ``MrbDefaultCfg``
     - ``MrbLayoutCfg``
   * - ``num_tables``
     - 64
     - 4
   * - ``num_queues``
     - 16
     - 4
   * - ``read_ids``
     - 256
     - 32
   * - ``slots_per_pipe``
     - 64
     - 2
   * - ``queue_slot_cap``
     - 128
     - 4
   * - ``window_rows`` / ``window_beats``
     - 64 / 256
     - 16 / 64
   * - ``dedup_entries``
     - 64
     - 8
   * - ``cache_sets`` / ``cache_ways`` / ``cache_banks``
     - 256 / 8 / 8
     - 16 / 4 / 2
   * - ``mshrs`` / ``miss_filter``
     - 64 / 16
     - 8 / 4
   * - ``row_locks`` / ``hold_entries``
     - 128 / 516
     - 34 / 20
   * - ``count_entries``
     - 192 (324 in ``MrbTrainCfg``)
     - 16
   * - ``index_chunks``
     - 256
     - 8
   * - ``write_ids``
     - 64
     - 8
   * - ``optim_rows`` / ``optim_beats``
     - 128 / 1024
     - 2 / 64

``max_burst_beats`` and ``input_fifo_beats`` keep their full values. The row
lock, hold and count pools are the smallest that the sizing rules of
``mrb_rowlock`` and ``mrb_tblver`` allow with two slots per pipe, and the
count pool also holds the entries of ``mrb_train``. The cache keeps four ways
because its data RAMs are split into two groups of ways.

Every field of the table sets how many copies of an entry a unit holds. None
sets a pipeline depth. The stage counts of the adders and multipliers, the
64 lanes of a pipe, the 512-bit beat and the register stages of each unit are
package constants or fixed in the unit, so they are the same as in the full
design, and the arrays that sit on macros at full size still do. Note that
paths whose depth grows with a count are shorter at the reduced sizes. These
are the picks over slots, the searches over dedup entries and MSHRs, and ID
allocation, and they are timed at full size by ``make synth`` only.

Several units stay large at these sizes, because most of their logic is set
by package constants rather than by ``Cfg``: the per-queue state of 16 queues
(``MaxQueues``), which also sets the width of many unit ports, and the 64
lanes and 512-bit beats of each pipe. One layout run is kept to about 15,000
cells, because 60,000 ASAP7 cells take 18 GB in the flow.
