Test plan
=========

The block is verified at two levels. Each hard unit has a self-checking
testbench of its own in ``dv/unit/``, with an independent model written in
the testbench. The top level is verified by ``dv/tb/tb_mrb_infer.sv`` against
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
       and lock waits, interrupts, resets in mid-traffic
   * - ``tb_mrb_qsched``
     - ``mrb_qsched``
     - strict priority, weighted fairness by rows, pause, reweight, caps,
       slot uniqueness
   * - ``tb_mrb_fetch``
     - ``mrb_fetch``
     - every index issued or retired exactly once, addresses, weights,
       range policies, poison and stops, job ends, parking, window credits
   * - ``tb_mrb_tblver``
     - ``mrb_tblver``
     - versions, count pool, watermarks, commit every cycle, 128 superseded
       versions held
   * - ``tb_mrb_rowlock``
     - ``mrb_rowlock``
     - no read of a locked row passes, lock acknowledge after the older
       epoch drains, held reads resume, invalidation before release
   * - ``tb_mrb_cache``
     - ``mrb_dedup``, ``mrb_cache``
     - every request served once with its own row and version, followers,
       merges, invalidation, victim preference
   * - ``tb_mrb_cache_race``
     - ``mrb_dedup``, ``mrb_cache``
     - the protocol model counterexamples as directed races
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
     - arrival bound, deterministic bit exactness, retire runs, throughput
   * - ``tb_mrb_out``
     - ``mrb_out``
     - per-queue order, packing, conversions, MEAN scale, records
   * - ``tb_mrb_bfm``
     - testbench models
     - memory and stream sink protocol checks flag bad traffic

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
ml-dtypes. ``perf_arrival_bf16`` and ``perf_determ_bf16`` measure read-beat
slot use under the target conditions.

Planned
-------

These cases have their rule in the specification and no test yet, because
the training variant is not built.

.. list-table::
   :header-rows: 1

   * - Case
     - Test to add
   * - A gradient segment names a row beyond the row count of the version it
       uses, after a commit shrank the table.
     - The segment is skipped or the job aborts by policy, and the memory
       model sees no write outside the table.
   * - One row is used by more than 65,535 bags of a batch.
     - The row is one segment and gets one Adagrad update, bit exact against
       the model.
   * - Forward row r and gradient vector r of the same table are read at once.
     - Neither is served from the other's data.
   * - The last gradient bags of a version complete while the optimizer holds
       rows.
     - The version does not retire until the rows are written and unlocked.
   * - A commit changes the dimension of a table during a lookup job.
     - The job stops with ``SHAPE_CHANGE`` at the first bag on the new
       dimension (top level; covered today by ``tb_mrb_fetch`` only).
   * - Queues on other tables during a commit.
     - They keep at least 85% of their throughput.
