# Mareeba-EMB

Mareeba-EMB is a pooled embedding gather, reduce and update engine for
recommendation accelerators. It serves 64 tables and 16 job queues through two
512-bit AXI4 ports, converts FP32, BF16, FP16, INT8_RW and INT4_RW rows to
binary32, and reduces each bag of rows through 128 lanes at 400 MHz. Table
swaps and row patches take effect while lookups run. The training variant
also updates rows in place with SGD or row-wise Adagrad. The RTL is
SystemVerilog.

```
            APB4                              AXI4-Stream (infer) or
             |                                memory writes (train)
          mrb_regs --- mrb_tblver                          ^
             |             |                            mrb_out ----> mrb_optim (train)
        mrb_qsched --- mrb_fetch                          ^   ^          |   |
                           |                              |   |      locks  rows, state
                      mrb_rowlock <-----------------------+---+----------+   |
                           |                          mrb_pool x2            |
                       mrb_dedup                          ^                  |
                           |                        mrb_dequant x2           |
                       mrb_cache ---- hits ---------------+                  |
                           |                              |                  |
                      mrb_axim x2 ---- row beats ---------+ <----------------+
                           |
                  AXI4 memory ports 0, 1
```

Both variants are thin wrappers of one core (`rtl/mrb_core.sv`) with a
`Train` parameter.

## Variants

| variant | memory ports | output | configuration |
| --- | --- | --- | --- |
| `mrb_infer` | AR and R | AXI4-Stream with completion records | `MrbDefaultCfg` |
| `mrb_train` | AR, R, AW, W, B | vectors and records in memory, gradient jobs and optimizer | `MrbTrainCfg` |

## Features

- APB4 registers for 16 queues (ring, doorbell, priority, weight, pause, slot
  cap, completion count, first error, and in `mrb_train` the completion ring
  producer and consumer) and 64 tables (staging, commit with acknowledge and
  version, retire watermark), row locks, counters and three level interrupts.
- Job rings in memory, descriptors of 128 bytes, CSR offsets and indices in
  int32 or int64, up to 2^20 bags of up to 65,535 indices.
- Strict priority between four levels and deficit round robin by rows within
  a level, with refunds for withdrawn grants.
- Index range policies zero, skip and abort, with poisoned bags that still
  complete and a record that reports the lowest bad bag.
- Table commit without draining, a version count pool (192 entries, 324 in
  `mrb_train`), retire watermark per table.
- A row lock table shared by host patches and the optimizer, with locks of
  one row granted in order, a hold queue, parking of the bag, and the
  two-epoch drain.
- A 64-entry dedup window, a 256 KiB 8-way cache banked by set with version
  tags, second-touch allocation into any way from either pipe, retired lines
  preferred as victims, 64 MSHRs with merging, and row invalidation.
- Two AXI4 masters with 256 read IDs each, bursts of up to four beats split
  at 4 KiB, the scale beat of quantized rows first, and errors reported per
  job. In `mrb_train` also 64 write IDs per port, whole bursts buffered before
  W, and four write clients (vectors, records, optimizer rows and state).
- Two pipes of 64 lanes that dequantize every row format, and accumulate SUM,
  MEAN, MAX and WSUM in 64 slots each, in arrival order or, through a 64-row
  reorder window that head rows bypass, in deterministic order.
- Output in FP32, BF16 or FP16, in dispatch order per queue, with MEAN scaled
  through a pipelined correctly rounded divider: on the stream with a
  completion record after each job (`mrb_infer`), or to the job's output array
  with the record written to the completion ring after every vector write has
  completed (`mrb_train`).
- Gradient jobs (`mrb_train`): row-grouped segments accumulated as
  deterministic WSUM bags from the gradient array, then SGD or row-wise
  Adagrad with FP32 state, pipelined square root and divide, FP16 round to
  nearest even and BF16 stochastic rounding from a 32-bit LFSR, under row
  locks, up to 128 rows in progress.

## Documents

- `doc/interface.rst`: the specification of ports, registers, formats,
  numerics, errors and ordering, with the training variant's write channels,
  completion rings, gradient jobs and bit-exact optimizer arithmetic.
- `doc/microarchitecture.rst`: the units and the contracts between them.
- `doc/protocol_models.rst`: the Murphi models of the row protocol and the
  cache pipeline, and what they found.
- `doc/test_plan.rst`: the unit and top-level tests and the cases still to test.
- `doc/design_review.rst`: faults found in the plans of both variants, their
  fixes, and the tests that cover them.
- `sw/mrb_regs.h`: the register map and the job and record layouts for
  software.
- `dv/mutants/README.rst`: the planted test bugs and how they are run.

## Running

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both variants, and the register header |
| `make test` | unit tests and top-level tests (`VARIANT=infer` or `train`, `SEED=n`, `TEST=name`, `UNITS=0` to skip the unit tests) |
| `make elab` | Yosys reads both variants whole and fails on a latch, a loop, an undriven or a multiply driven net |
| `make mutants` | applies each planted fault of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make perf` | the two throughput tests of `VARIANT` |
| `make model` | the Murphi protocol models (needs the Debian package `rumur`; not run in CI) |
| `make synth UNIT=name` | ASAP7 synthesis and static timing at 400 MHz of one unit, or of a variant with `UNIT=mrb_infer` (not run in CI) |

CI runs `bash .ci/run`, which installs what it needs and runs `make lint`,
`make elab`, the unit and top-level tests of `mrb_infer`, the top-level tests
of `mrb_train`, and `make mutants`. The waivers of `make lint` are in
`rtl/lint.vlt`, each with its reason. The NumPy check uses the PyPI packages
`numpy` and `ml-dtypes`. The RAM wrappers use the ASAP7 fakeram and
fakeregfile macros when `SYNTHESIS` (or `MRB_RAM_MACROS`) is defined, with
simulation models of the macros in `dv/models/`.

## Measured results

| figure | target | measured | by |
| --- | --- | --- | --- |
| read-beat slots used per port, arrival order, BF16 dim 128, pooling factor 32, uniform indices over 4M rows, 16 queues, 400-cycle latency, random return order | 90% | 99% and 99% on `mrb_infer`, 99% and 99% on `mrb_train` | `make perf` (`perf_arrival_bf16`) |
| the same in deterministic order | 75% | 65% and 65% on both variants (missed) | `make perf` (`perf_determ_bf16`) |
| the same with INT8_RW rows, stride 192 | 90% | 91% and 91% | `make test TEST=perf_int8` |
| the same with INT4_RW rows, compute-bound at half a port | 45% | 62% and 62% | `make test TEST=perf_int4` |
| rows per cycle kept by queues on other tables while one table is committed and patched repeatedly | 85% | 97% for the worst queue (`mrb_infer`) | `make test TEST=commit_load` |
| commit acknowledge after the COMMIT write | 64 cycles | 3 cycles at most | `make test TEST=commit_load` (checked by the host model) |
| cache hits on a hot set of six rows in one set | 8 ways hold them | 99% (62% before allocation used all eight ways) | `make test TEST=tb_mrb_cache` |
| MEAN vectors per cycle, dim 8, one row per bag | full rate | 0.986 | `make test TEST=tb_mrb_out` |
| cycles per one-bag job on one queue, 100-cycle memory | descriptor read hidden | 225 (327 before the descriptor prefetch) | `make test TEST=tb_mrb_fetch` |
| optimizer rows per cycle, dim 128 BF16, Adagrad, 400-cycle memory | not bounded below the ports | 0.064 (unit testbench) | `make test TEST=tb_mrb_optim` |
| unit tests | pass | 18 of 18 pass | `make test` |
| top-level tests of `mrb_infer` | pass | 38 of 42 pass, 4 known failures | `make test` |
| top-level tests of `mrb_train` | pass | 55 of 61 pass, 6 known failures | `make test VARIANT=train` |
| planted faults | all killed, at most two waived | 38 of 41 killed, m29 proved equivalent, m05 and m13 waived | `make mutants` |
| `mrb_fp_add` worst setup slack, WC corner, synthesis only | >= 0 ps at 2,500 ps | 788.5 ps, 2,814 cells | `make synth UNIT=mrb_fp_add` |
| `mrb_fp_mul` worst setup slack, WC corner, synthesis only | >= 0 ps at 2,500 ps | 234.0 ps, 5,312 cells | `make synth UNIT=mrb_fp_mul` |
| `mrb_qsched` worst setup slack, WC corner, synthesis only | >= 0 ps at 2,500 ps | 301.8 ps, 10,442 cells | `make synth UNIT=mrb_qsched` |
| `mrb_tblver` worst setup slack, WC corner, synthesis only | >= 0 ps at 2,500 ps | -442.6 ps (`snap_table` to `commit_ready`), 157,885 cells | `make synth UNIT=mrb_tblver` |
| Murphi row protocol model | pass | pass, 8,015,023 states | `make model` |
| Murphi cache pipeline model | pass | pass, 45,299 states | `make model` |

The `mrb_fp_add`, `mrb_fp_mul` and `mrb_qsched` figures and the two Murphi
runs were measured before the latest changes to those units and were not
repeated. Arrival-order vectors are checked against the error bound and
deterministic vectors and optimizer rows bit for bit in every top-level test.

## Known issues

- Deterministic order misses its target after two attempts: 65% of read-beat
  slots per port against 75% on both variants (`perf_determ_bf16`). Head rows
  now bypass the reorder window, but the rows in flight per pipe stay bounded
  by the 64-row window plus the bags whose head is in flight.
- Gradient segments are limited to 65,535 entries and a longer one is
  rejected with `BAD_OFFSETS`, against 2^36 - 1 in the specification, because
  sequence numbers are 16 bits (`grad_long`, a known failure).
- `commit_load` is listed as a known failure on `mrb_train`. A queue on
  another table kept 80% of its rate during commits against 85% on one build
  (97% on `mrb_infer`), and 127% on the build that fixed a fetch request that
  moved while it waited. The rate counts whole 32-row bags, so the check is
  coarse, and the figure is not yet stable.
- Before the scoreboard fix that checks every lookup vector written to
  memory, the `mrb_train` top-level tests did not compare the vectors of most
  lookup jobs, so only runs from that fix on count.
- `sched_priority`, `sched_weights` and `sched_change` fail. They expect a
  higher level, or every queue of a level, to be eligible at every decision,
  which the specification does not promise. One queue forms its bags at about
  0.31 rows per cycle, so a lone queue cannot fill the ports, and the shares
  at the ports drift from the weights. The tests are to be aligned with the
  specification, and the per-queue bag rate raised.
- The index buffer still holds four chunks per slot, so a lone bag issues
  about 64 int32 indices per memory latency and a 65,535-row bag takes about
  471,000 cycles (`big_bag`). `Cfg.index_chunks` must equal four times
  `Cfg.slots_per_pipe`.
- The next job's descriptor is prefetched but its first offsets are not, so a
  stream of one-bag jobs on one queue still costs about two memory latencies
  per job.
- Gradient bags of one queue are dispatched one at a time, about 7 cycles
  each, and the optimizer takes about 0.064 rows per cycle at dimension 128
  in its unit testbench: its header lookup is not overlapped with the beats,
  a lock takes 3 to 4 cycles, and releases invalidate one row at a time.
- Optimizer tickets retire in order, so a row held by a long host lock stalls
  new updates once all 128 tickets are out.
- Software may hold at most 32 row locks. A 33rd lock command stalls the APB
  write until one is freed.
- In `mrb_train`, `mrb_out` holds a queue's `job_end` until its record's B
  response, which also holds the fetch unit's single `job_end` register for
  other queues meanwhile. One output buffer serves both ports, so a stalled
  port stalls the other port's vectors.
- The write intake of `mrb_axim` takes one run at a time, so a client that
  stalled in the middle of a run would block the other clients. No client
  does so today.
- No full-design synthesis has finished: two attempts at `make synth
  UNIT=mrb_infer` were stopped by their time limits on a loaded machine, so
  there is no full-design slack, cell count or area, and no layout.
- `mrb_tblver` misses timing at unit level (-442.6 ps from `snap_table` to
  `commit_ready`, a path the count rework added), and its 64 active
  descriptors (6,976 bits) are still in flops above the 4,096-bit limit for
  arrays outside the RAM wrappers, because the snapshot is combinational.
- Paths not timed yet: the MEAN and head-update pickers in `mrb_pool` and
  `mrb_out` (priority encoders over 128 and 64 entries), the share counters of
  `mrb_rowlock` (a 128-bit population count) and the record address of
  `mrb_out`.
- The retire watermark can trail a dying version by a few cycles, because
  dead count entries are unlinked one per cycle.
- `mrb_rowlock.sv`, `mrb_fetch_job.sv` and `mrb_out.sv` are over the
  600-line guideline and are to be split.
- The simulation models of the ASAP7 macros are used by unit and top-level
  tests only when built with `+define+MRB_RAM_MACROS -f dv/models/models.f`,
  which no listed test does. The models assume that read data hold between
  reads, which the Liberty files do not state.
- The Murphi row protocol model took 587 s on a loaded machine, over the
  300 s limit of `make model`. Neither model covers two pipes, eight ways or
  the rule that keeps two fills off one cache data RAM, which
  `tb_mrb_cache_race` tests instead.
- The reference model does not yet accept the infinity that the
  specification allows for an arrival-order sum that overflows, so
  `repeat_row` uses rows of ordinary size.
- `patch_evict` cannot see an eviction at the ports and only makes one
  likely, and `slverr_commit` times the commit from the expected latency.
- No SymbiYosys proofs, coverage measurement or gate-level reset check yet.
- `.ci/run` took about 80 minutes on 8 cores, with other builds sharing the
  machine, against the half-hour aim. Most of it is the C++ compile of the two
  top-level testbenches and of the unit testbench of every mutant copy.
- `tb_mrb_train.sv` and `tb_mrb_infer.sv` repeat their clock, reset and
  watchdog code, and `mrb_rr_arb` moves its pick while a request waits, which
  callers must allow for.
