# Mareeba-EMB

Mareeba-EMB is a pooled embedding gather, reduce and update engine for
recommendation accelerators. It serves 64 tables and 16 job queues through two
512-bit AXI4 read ports, converts FP32, BF16, FP16, INT8_RW and INT4_RW rows to
binary32, and reduces each bag of rows through 128 lanes at 400 MHz. Table
swaps and row patches take effect while lookups run. The RTL is SystemVerilog.

```
            APB4                                     AXI4-Stream
             |                                            ^
          mrb_regs --- mrb_tblver                          |
             |             |                            mrb_out
        mrb_qsched --- mrb_fetch                          ^   ^
                           |                              |   |
                      mrb_rowlock                     mrb_pool x2
                           |                              ^
                       mrb_dedup                    mrb_dequant x2
                           |                              ^
                       mrb_cache ---- hits ---------------+
                           |                              |
                      mrb_axim x2 ---- row beats ---------+
                           |
                  AXI4 memory ports 0, 1
```

## Variants

| variant | memory ports | output | state |
| --- | --- | --- | --- |
| `mrb_infer` | AR and R | AXI4-Stream with completion records | built |
| `mrb_train` | AR, R, AW, W, B | vectors and records in memory, optimizer | not built |

## Features in mrb_infer

- APB4 registers for 16 queues (ring, doorbell, priority, weight, pause, slot
  cap, completion count, first error) and 64 tables (staging, commit with
  acknowledge and version, retire watermark), row locks, counters and three
  level interrupts.
- Job rings in memory, descriptors of 128 bytes, CSR offsets and indices in
  int32 or int64, up to 2^20 bags of up to 65,535 indices.
- Strict priority between four levels and deficit round robin by rows within
  a level.
- Index range policies zero, skip and abort, with poisoned bags that still
  complete and a record that reports the lowest bad bag.
- Table commit without draining, 192 version count entries, retire watermark
  per table.
- Row lock check with a hold queue, parking of the bag, and the two-epoch
  drain for row patches.
- A 64-entry dedup window, a 256 KiB 8-way cache banked by set with version
  tags, second-touch allocation, 64 MSHRs with merging, and row invalidation.
- Two AXI4 read masters with 256 IDs each, bursts of up to four beats split at
  4 KiB, the scale beat of quantized rows first, and errors reported per job.
- Two pipes of 64 lanes that dequantize every row format, and accumulate SUM,
  MEAN, MAX and WSUM in 64 slots each, in arrival order or, through a reorder
  window, in deterministic order.
- Output in FP32, BF16 or FP16 on the stream, in dispatch order per queue,
  with a completion record after each job.

## Documents

- `doc/interface.rst`: the specification of ports, registers, formats,
  numerics, errors and ordering.
- `doc/microarchitecture.rst`: the units and the contracts between them.
- `doc/protocol_models.rst`: the Murphi models of the row protocol and the
  cache pipeline, and what they found.
- `doc/test_plan.rst`: the unit and top-level tests and the cases still to test.
- `doc/design_review.rst`: faults found in the plan, their fixes, and the
  tests that cover them.
- `sw/mrb_regs.h`: the register map and the job and record layouts for
  software.
- `dv/mutants/README.rst`: the planted test bugs and how they are run.

## Running

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped variant, and the register header |
| `make test` | unit tests and top-level tests (`VARIANT=infer`, `SEED=n`, `TEST=name`) |
| `make elab` | Yosys reads the whole design and fails on a latch, a loop, an undriven or a multiply driven net |
| `make mutants` | applies each planted fault of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make model` | the Murphi protocol models (needs the Debian package `rumur`; not run in CI) |
| `make synth UNIT=name` | ASAP7 synthesis and static timing of one unit at 400 MHz (not run in CI) |

CI runs `bash .ci/run`, which installs what it needs and runs
`make lint test elab mutants`. The waivers of `make lint` are in
`rtl/lint.vlt`, each with its reason. The NumPy check uses the PyPI packages
`numpy` and `ml-dtypes`.

## Measured results

| figure | target | measured | by |
| --- | --- | --- | --- |
| read-beat slots used per port, arrival order, BF16 dim 128, pooling factor 32, uniform indices over 4M rows, 16 queues, 400-cycle latency, random return order | 90% | 99% on port 0, 99% on port 1 | `make perf` (`perf_arrival_bf16`) |
| the same in deterministic order | 75% | 61% on port 0, 61% on port 1 (missed) | `make perf` (`perf_determ_bf16`) |
| commit acknowledge after the COMMIT write | 64 cycles | 3 cycles at most | `make test` (`commit_running`, checked by the host model) |
| top-level tests | pass | 32 of 32 pass | `make test` |
| unit tests | pass | 13 of 13 pass | `make test` |
| planted faults | all killed, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |
| Murphi row protocol model | pass | pass, 8,015,023 states | `make model` |
| Murphi cache pipeline model | pass | pass, 45,299 states | `make model` |
| `mrb_fp_add` worst setup slack, WC corner, synthesis only | >= 0 ps at 2,500 ps | 788.5 ps, 2,814 cells | `make synth UNIT=mrb_fp_add` |
| `mrb_fp_mul` worst setup slack, WC corner, synthesis only | >= 0 ps at 2,500 ps | 234.0 ps, 5,312 cells | `make synth UNIT=mrb_fp_mul` |
| `mrb_qsched` worst setup slack, WC corner, synthesis only | >= 0 ps at 2,500 ps | 301.8 ps, 10,442 cells | `make synth UNIT=mrb_qsched` |
| `mrb_rowlock` worst setup slack, WC corner, synthesis only, hold RAM cut to one row | >= 0 ps at 2,500 ps | 268.6 ps, 71,025 cells | `make synth UNIT=mrb_rowlock SYNTH_MOCK_LARGE_MEMORIES=1` |

Every top-level test checks arrival-order vectors against the error bound and
deterministic vectors bit for bit. The throughput kept by other queues during
a commit, full-design timing and layout have no measurement yet.

## Known issues

- `mrb_train` is not built, so gradient jobs, the optimizer, memory output and
  completion rings are missing, and only `mrb_infer` is linted, tested and
  elaborated.
- Deterministic order misses its 75% target: 61% per port measured by
  `make perf`. The pool sends no head updates, because `pipe_beat_t` does not
  carry whether a row was issued with window space, so every row of a
  deterministic bag but the first takes window space, and the 64-row window
  bounds the rows in flight per pipe. Carrying that bit from `mrb_fetch` to
  the pool would let head rows bypass the window.
- `mrb_fetch` reads a queue's next descriptor only after the previous job's
  dispatch has ended, which costs about two memory latencies per job.
- `mrb_fetch` holds four index chunks per slot, so one large bag alone issues
  about 64 int32 indices per memory latency. `Cfg.index_chunks` must equal four
  times `Cfg.slots_per_pipe`.
- `mrb_cache` lets each port allocate only in its own four of the eight ways.
- `mrb_cache` prefers as victims only lines below the retire watermark of the
  requesting row's own table.
- `mrb_dedup` drives `req_ready` from its 64-entry key match in the same cycle,
  a likely critical path. Its follower store is split 64 per pipe.
- `mrb_tblver` keeps the 64 active descriptors (6,976 bits) in flops, above the
  4,096-bit limit for arrays outside the RAM wrappers, because snapshots are
  combinational.
- `mrb_rowlock` shares lock entries between the host and the optimizer, so a
  lock by one of a row the other holds is acknowledged at once. This must be
  fixed before the training variant.
- `mrb_rowlock` lets held requests re-enter in hold-queue order, so a hot row
  that is locked again quickly can hold them back repeatedly.
- The version count pool is sized for one superseded version per accumulator
  slot. Gradient bags of the training variant keep their count after their
  slot is freed, so the bound must be revisited there.
- `mrb_out` shares one iterative reciprocal (about 25 cycles) between both
  pipes, so MEAN bags with many distinct row counts are throttled.
- `mrb_pool` drains one accumulator at a time, with a gap of about three
  cycles between vectors of one pipe.
- A bag of 65,535 rows alone takes about 460,000 cycles, because each slot
  keeps only four index chunks in flight (test `big_bag`).
- Unit synthesis found combinational paths from port to port through
  `mrb_qsched` (producer index to `job_pending`) and `mrb_rowlock`
  (`checked_ready` to `req_ready`). They meet timing inside the unit but use
  both port budgets at the top level.
- The testbench skips its port checks on the first edges of the first reset,
  because the simulation starts in reset without a falling edge.
- No full-design synthesis, layout or timing yet. The RAM wrappers are not
  mapped to the ASAP7 fakeram macros, and `mrb_tblver` and `mrb_dequant` did
  not finish unit synthesis in the time given.
- No SymbiYosys proofs, no coverage measurement and no gate-level reset check
  yet.
- `.ci/run` takes about 28 minutes on 8 cores, over the ten-minute aim. Most
  of it is Verilator's C++ compile of the top-level testbench and of the
  mutant copies, and the two throughput tests.
