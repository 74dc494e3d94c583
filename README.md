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
  cap, completion count, first error, idle status, and in `mrb_train` the
  completion ring producer and consumer) and 64 tables (staging, commit with acknowledge and
  version, retire watermark), row locks, counters and three level interrupts.
- Job rings in memory, descriptors of 128 bytes, CSR offsets and indices in
  int32 or int64, up to 2^20 bags of up to 65,535 indices, and gradient
  segments of up to 2^36 - 1 entries.
- Index and weight reads of each pipe share two pools of
  `Cfg.index_chunks / 2` chunks, with a floor of one chunk per slot, so one
  large bag can keep a port busy.
- Strict priority between four levels and deficit round robin by rows within
  a level, with refunds for withdrawn grants. Lower levels are served while a
  level waits for a late queue in credit. One accumulator slot is kept for
  every queue with no bag in flight, so bags parked on a locked row cannot
  take every slot (a queue alone holds at most 113 of the 128).
- Index range policies zero, skip and abort, with poisoned bags that still
  complete, in error whatever their row count, and a record that reports the
  lowest bad bag. A bag on a table descriptor that is not valid leaves as a
  vector of 8 elements in error.
- Table commit without draining, a version count pool (192 entries, 324 in
  `mrb_train`), retire watermark per table.
- A row lock table shared by host patches and the optimizer, with locks of
  one row granted in order, a lock pipeline that takes one lock per cycle,
  held reads on a list per lock, parking of the bag, the two-epoch drain,
  and a refusal with PSLVERR of a software lock beyond the 32 of the host
  share.
- A 64-entry dedup window, a 256 KiB 8-way cache banked by set with version
  tags, second-touch allocation into any way from either pipe, retired lines
  preferred as victims, 64 MSHRs with merging, and row invalidation.
- Two AXI4 masters with 256 read IDs each, bursts of up to four beats split
  at 4 KiB, the scale beat of quantized rows first, and errors reported per
  job. In `mrb_train` also 64 write IDs per port, whole bursts buffered before
  W, and four write clients (vectors, records, optimizer rows and state).
- Two pipes of 64 lanes that dequantize every row format, and accumulate SUM,
  MEAN, MAX and WSUM in 64 slots each, in arrival order or, through a 64-row
  reorder window that head rows bypass, in deterministic order. In arrival
  order a slot keeps up to four partial sums in its unused groups, folded
  when the vector drains.
- Output in FP32, BF16 or FP16, in dispatch order per queue, with MEAN scaled
  through a pipelined correctly rounded divider: on the stream with a
  completion record after each job (`mrb_infer`), or to the job's output array
  with the record written to the completion ring after every vector write has
  completed (`mrb_train`).
- Gradient jobs (`mrb_train`): row-grouped segments accumulated as
  deterministic WSUM bags from the gradient array, then SGD or row-wise
  Adagrad with FP32 state, pipelined square root and divide, FP16 round to
  nearest even and BF16 stochastic rounding from a 32-bit LFSR, under row
  locks, up to 128 rows in progress. A gradient bag leaves `mrb_out` only
  against optimizer credit, so bags that the optimizer has no room for wait
  in their slots and never hold back other queues' vectors. The optimizer
  holds one lock of a row at a time and places the locks of different rows
  in any order, and part of its tickets and buffers is kept for queues with
  no segment in it, so segments that wait for a locked row do not stop the
  gradient jobs of other queues.

## Documents

- `doc/interface.rst`: the specification of ports, registers, formats,
  numerics, errors and ordering, with the training variant's write channels,
  completion rings, gradient jobs and bit-exact optimizer arithmetic.
- `doc/microarchitecture.rst`: the units and the contracts between them.
- `doc/protocol_models.rst`: the Murphi models of the row protocol and the
  cache pipeline, and what they found.
- `doc/test_plan.rst`: the unit and top-level tests and the cases still to test.
- `doc/implementation.rst`: synthesis and layout constraints, the reduced
  layout sizes and the layout results.
- `doc/design_review.rst`: faults found in the plans of both variants, their
  fixes, and the tests that cover them.
- `sw/mrb_regs.h`: the register map and the job and record layouts for
  software.
- `dv/mutants/README.rst`: the planted test bugs and how they are run.

## Running

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both variants, and the register header |
| `make test` | unit tests and top-level tests (`VARIANT=infer` or `train`, `SEED=n`, `TEST=name`, `UNITS=0` to skip the unit tests, `TOPS=0` to run them alone, `PLUSARGS="+NAME=value ..."` appended to every top-level test's command line) |
| `make elab` | Yosys reads both variants whole and fails on a latch, a loop, an undriven or a multiply driven net |
| `make coverage` | merges the coverage data of both variants' test runs and prints line, branch and cover point figures (after `make test` of both variants, as `.ci/run` runs them) |
| `make formal` | the SymbiYosys proofs in `formal/` and their planted faults |
| `make formal-deep` | the deeper dedup and retire-at-zero runs of `formal/sby/deep`, up to an hour each (not run in CI) |
| `make mutants` | applies each planted fault of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make perf` | the two throughput tests of `VARIANT` |
| `make model` | the Murphi protocol models (needs the Debian package `rumur`; not run in CI) |
| `make synth UNIT=name` | ASAP7 synthesis and static timing at 400 MHz of one unit (not run in CI) |
| `make synth` | both variants bottom up, `mrb_infer` and then `mrb_train`, as below (not run in CI) |
| `make synth VARIANT=infer` or `train` | the whole variant bottom up: one flow run per unit with its parameters from the variant, a Liberty timing model of each unit at WC and BC, and the glue mapped with the units as black boxes and timed in OpenSTA with the models in their place, setup at WC and hold at BC (not run in CI) |
| `make synth VARIANT=infer SYN_RESUME=1` | elaborates and splits the variant again in its folder, keeps every unit whose split design is unchanged, runs the others again and times the variant again (not run in CI) |
| `make pnr` | every unit of both variants at the reduced sizes of `MrbLayoutCfg` by the stock OpenROAD flow, a unit that is the same in both variants once, `PNR_JOBS` at a time (1 by default), each with its report and the reset check of its netlist; goes on past a failure and fails if any unit fails or is not laid out (not run in CI) |
| `make pnr VARIANT=infer` or `train`, `make pnr UNIT=name` | every unit of one variant, or one unit's layout, report and reset check (`VARIANT=train` for the `mrb_train` form of a unit, `UNIT=mrb_layout_axim_train` for the `mrb_train` memory port; not run in CI) |
| `make pnr-size UNIT=name`, `make pnr-report UNIT=name` | a unit's cell count at the layout sizes, and the report of a finished layout again (not run in CI) |
| `make pnr-blocks UNIT=name`, `make pnr-blocks-size UNIT=name` | a unit laid out from the blocks that `syn/blocks.mk` names, each block laid out, checked and abstracted first and the unit then laid out with them as macros; and a unit's cells by module after hierarchical synthesis (not run in CI) |
| `make gates UNIT=name` | the synthesized netlist of a unit from X through reset in Icarus on the ASAP7 cell models, failing on an unknown control output or handshake field (not run in CI) |
| `make gates-top UNIT=name` | the top-level tests of `VARIANT` (`TEST`, or the whole list) with one unit as its synthesized netlist at the variant's parameters, on the ASAP7 cell models in Verilator (not run in CI) |

CI runs `bash .ci/run`, which installs what it needs and runs `make lint`,
`make elab`, `make formal`, the unit tests, the top-level tests of both
variants, `make coverage` and `make mutants`. Every step takes its jobs from
one pool of a slot per core (`nproc`, or `JOBS`), kept as lock files in
`build/slots` by `dv/slots.sh`. A step that needs several slots takes them
all at once, so that no waiting step holds part of what another needs. The
`mrb_train` testbench builds first with five eighths of the slots and the
`mrb_infer` testbench with a quarter. The unit tests, lint, elaboration and
the proofs come next, and then the
top-level tests of both variants, longest first. The mutants start once the
unit tests have built, reuse their objects through ccache, and take only
slots that no other step waits for. Each step writes its output and wall time
to `build/steps/`, and the run ends with every step's time and the total.
Every testbench that `make test` builds has line and branch
coverage on (`COVERAGE=0` turns it off), and the `mrb_train` top-level
testbench runs on the simulation models of the ASAP7 macros. The waivers of `make lint` are in
`rtl/lint.vlt`, each with its reason. The NumPy check uses the PyPI packages
`numpy` and `ml-dtypes`. The RAM wrappers use the ASAP7 fakeram and
fakeregfile macros when `SYNTHESIS` (or `MRB_RAM_MACROS`) is defined, with
simulation models of the macros in `dv/models/`.

The top-level tests start longest first, by the run times kept in
`dv/tests/durations.txt` (variant, test, seed and seconds on each line), and
in list order while that file is absent. A test without a time there starts
before all timed tests, in list order, and a test timed only on the other
variant takes that variant's time. The record holds every top-level test
of both variants, from one full run of `.ci/run`. Every
`make test` writes the run times of its own tests in the same form to
`build/test/durations.txt`, so the record is refreshed after a full run by
joining that file from both variants' steps (`build/test/` and
`build/train/test/` under `.ci/run`).

The top-level testbenches compile Verilator's generated C++ at `-O1` rather
than Verilator's default `-Os`, which cuts the C++ build of `mrb_train`, the
first part of the critical path of CI, by about two thirds. The unit
testbenches keep `-Os`, because `-O1` took more compiler time for
`tb_mrb_cache` in one measurement. The figures below come from one Verilation of
`tb_mrb_train` with the flags of `dv/run_tests.sh` (coverage on, three output
groups as at `-j 3`), compiled and run with two jobs at low priority while
other builds held the machine at a load average of 10 to 25 on 8 cores.

| measured on `tb_mrb_train` | `-O0` | `-O1` | `-O2` | `-Os` |
| --- | --- | --- | --- | --- |
| g++ on `Vtb_mrb_train_tb_mrb_train__18.cpp` (2.8 MB) alone | 8.7 s | 14.2 s | 45.2 s | 60.0 s |
| g++ on the largest group, `Vtb_mrb_train_vm_classes_0.cpp` (35 MB) | not run | 330 s | not run | 2,034 s |
| g++ on the group holding the testbench classes, `Vtb_mrb_train_vm_classes_2.cpp` (23 MB) | not run | 441 s | not run | 1,134 s |
| whole C++ build, `make -j 2` | not run | 734 s | not run | 2,108 s |
| `smoke` seed 1, run time | not run | 8 s | not run | 7 s |
| `perf_arrival_bf16` seed 1, run time | not run | 839 s (331 s of CPU) | not run | 836 s (334 s of CPU) |

The two runs of each test ran side by side on the two binaries, so that both
saw the same load, and all four passed. `-O0` compiles faster still, but its
simulation speed was not measured, so it was not taken.

## Measured results

| figure | target | measured | by |
| --- | --- | --- | --- |
| read-beat slots used per port, arrival order, BF16 dim 128, pooling factor 32, uniform indices over 4M rows, 16 queues, 400-cycle latency, random return order | 90% | 99% and 100% on `mrb_infer`, 100% and 100% on `mrb_train` | `make perf` (`perf_arrival_bf16`) |
| the same in deterministic order | 75% | 85% and 86% on `mrb_infer`, 85% and 85% on `mrb_train` (64.9% and 65.5% before the changes described below the table) | `make perf` (`perf_determ_bf16`) |
| the same with INT8_RW rows, stride 192 | 90% | 91% and 90% on `mrb_infer`, 91% and 91% on `mrb_train` | `make test TEST=perf_int8` |
| the same with INT4_RW rows, compute-bound at half a port | 45% | 62% and 62% | `make test TEST=perf_int4` |
| read beats kept by each queue on another table while one table is committed and patched repeatedly, against the same run without commits, over 40,000 cycles | 85% | 99.14% for the worst queue on `mrb_infer`, 99.34% on `mrb_train` | `make test TEST=commit_load` |
| commit acknowledge after the COMMIT write | 64 cycles | 3 cycles at most | `make test TEST=commit_load` (checked by the host model) |
| cache hits on a hot set of six rows in one set | 8 ways hold them | 99% (62% before allocation used all eight ways) | `make test TEST=tb_mrb_cache` |
| MEAN vectors per cycle, dim 8, one row per bag | full rate | 0.986 | `make test TEST=tb_mrb_out` |
| cycles per one-bag job on one queue, 100-cycle memory | descriptor read hidden | 232.4 at seed 1 (327 before the descriptor prefetch) | `make test TEST=tb_mrb_fetch` |
| cycles per one-bag job on one queue, 400-cycle read latency, write responses 60 to 100 cycles after the last W beat | at most 928, two memory latencies and the job's own reads | 866.9 on `mrb_infer`, 865.7 on `mrb_train`, over 54 jobs after 10 | `make test TEST=job_stream` |
| rows per cycle issued for one 65,535-row bag of distinct rows, 400-cycle memory | one per cycle | 0.994 (0.153 before the shared index buffer) | `make test TEST=tb_mrb_fetch_slots` |
| read-beat slots of its port used by a lone bag of 16,384 distinct BF16 rows at the top level | 90% | 100% on both variants (52.3% before the accumulator copies) | `make test TEST=lone_bag` |
| beats per cycle taken by one pool from a lone bag of BF16 rows of dimension 128 offered at one beat per cycle, rows whole / beats of all rows mixed | 0.9 | 1.000 / 1.000 (0.804 with whole rows before the accumulator copies) | `make test TEST=tb_mrb_pool` |
| cycles for eight bags of 65,535 rows of one row each | not set | 329,596 (471,008 before the shared index buffer) | `make test TEST=big_bag` |
| optimizer rows per cycle, dim 128, 400-cycle memory, FP32 SGD / FP32 Adagrad / BF16 SGD / BF16 Adagrad | about 0.25 (FP32) and 0.5 (BF16), what two ports carry | 0.096 / 0.093 / 0.106 / 0.105 (missed) | `make test TEST=tb_mrb_optim` |
| the same at the top level while lookups run on another table: gradient jobs of 560 segments on distinct rows drawn uniformly from a table of 65,536 rows, one entry each drawn from the gradient vectors of 64 forward bags, rate over a window of 320 rows after 80; every 500 cycles, on queues 1 and 2 in turn, a lookup job of four bags of eight rows drawn uniformly from a BF16 table of 4,194,304 rows of dimension 128, SUM in arrival order; read and write latency 400 to 416 cycles; 32-bit offsets and indices in every job | the unit figures less 10% (0.082 / 0.080 / 0.093 / 0.092) | at least 0.0351 / 0.0344 / 0.0393 / 0.0393, 5% below the lowest of 200 runs; highest 0.0448 / 0.0447 / 0.0499 / 0.0501 (missed) | `make test TEST=optim_rate VARIANT=train SEED=n PLUSARGS="+OPTIM_WIDTHS=32"`, n from 1 to 200 |
| the same with 64-bit offsets and indices in every job | the unit figures less 10% | at least 0.0238 / 0.0237 / 0.0240 / 0.0240, 5% below the lowest of 200 runs; highest 0.0326 / 0.0336 / 0.0332 / 0.0333 (missed) | `make test TEST=optim_rate VARIANT=train SEED=n PLUSARGS="+OPTIM_WIDTHS=64"`, n from 1 to 200 |
| the same with three lookup jobs of 16 bags of eight rows of that table kept pending on queue 1 in place of the paced lookups, 64-bit offsets and indices in every job | the unit figures less 10% | at least 0.0244 / 0.0242 / 0.0242 / 0.0243, 5% below the lowest of 200 runs; highest 0.0338 / 0.0339 / 0.0340 / 0.0340 (missed) | `make test TEST=optim_rate VARIANT=train SEED=n PLUSARGS="+OPTIM_LOAD=pending +OPTIM_WIDTHS=64"`, n from 1 to 200 |
| the same with the pending lookup jobs and 32-bit offsets and indices in every job | the unit figures less 10% | at least 0.0356 / 0.0349 / 0.0387 / 0.0388, 5% below the lowest of 200 runs; highest 0.0451 / 0.0454 / 0.0504 / 0.0501 (missed) | `make test TEST=optim_rate VARIANT=train SEED=n PLUSARGS="+OPTIM_LOAD=pending +OPTIM_WIDTHS=32"`, n from 1 to 200 |
| cycles per row release under traffic | no release holds lookups longer than a fill | 5.9 on average, 9 at most, 5 for a row of 4 lines (21 before) | `make test TEST=tb_mrb_cache` |
| unit tests | pass | 21 of 21 pass, in the last full run | `make test` |
| top-level tests of `mrb_infer` | pass | 73 of 73 pass, in the last full run | `make test` |
| top-level tests of `mrb_train` | pass | 118 of 119 pass, 1 known failure (`optim_rate`), in the last full run (missed) | `make test VARIANT=train` |
| planted faults | all killed, at most two waived | 39 of 42 killed, m29 proved equivalent, m05 and m13 waived, in the last full run | `make mutants` |
| `mrb_fp_add` worst setup slack, WC corner, synthesis only | >= 0 ps at 2,500 ps | 788.5 ps, 2,814 cells | `make synth UNIT=mrb_fp_add` |
| `mrb_fp_mul` worst setup slack, WC corner, synthesis only | >= 0 ps at 2,500 ps | 234.0 ps, 5,312 cells | `make synth UNIT=mrb_fp_mul` |
| units bottom up, each in its own run after `repair_design` and hold repair, before placement: worst setup slack at WC with the port budget, worst hold slack at BC, 2,500 ps clock | >= 0 ps | `mrb_infer`: every unit but `mrb_fetch_job` (-29.3 ps, `snap` to `init`, missed); `mrb_train`: every unit but `mrb_fetch_job` (-148.5 ps, `snap` to `first_bad_q`, missed); see the unit tables below | `make synth VARIANT=infer`, `VARIANT=train`, `make synth UNIT=name` |
| whole variant, the glue netlist timed in OpenSTA with a Liberty timing model of each unit in its place, setup at WC and hold at BC | >= 0 ps | `mrb_infer` +248.8 ps setup, worst inside `mrb_pool`, +422.2 ps on the worst path across units, +0.7 ps hold, constraint check clean; `mrb_train` +209.8 ps setup, worst inside `mrb_fetch_slots`, +372.5 ps on the worst path across units, +0.7 ps hold | `make synth VARIANT=infer`, `VARIANT=train` |
| unit layouts at `MrbLayoutCfg`, stock OpenROAD flow, 2,500 ps: every net routed, no DRC, setup and hold slack at WC / BC | routed, 0, >= 0 ps | `mrb_qsched` +204.8 / +367.9 setup, +5.0 / +6.0 hold, 0 DRC; `mrb_layout_rams` (8 macros) +1,058.1 / +1,310.3 setup, +76.9 / +1.8 hold, 0 DRC; `mrb_fetch_slots` passed with the flow before the clock pin rule; every other unit not laid out or stopped (missed); see the implementation manual, Layout results | `make pnr UNIT=name` |
| control outputs known after reset, netlist from X in Icarus | all units | 14 units pass (all but `mrb_pool` and `mrb_dequant`, not run) | `make gates UNIT=name` |
| RTL line and branch coverage over the unit tests and both variants' top-level tests, as Verilator counts its coverage points | 90% each | 99.8% of lines, 99.6% of branches | `make coverage` |
| cover points of the test plan | all hit | 128 of 128 | `make coverage` |
| SymbiYosys proofs | all proved | 5 proved (`mrb_qsched`, `mrb_axim_write`, `mrb_tblver`, `mrb_rr_arb`, `mrb_out_credit`), 4 bounded (`mrb_dedup` at depth 13, `mrb_tblver_bounded` at depth 10, `mrb_rowlock` at depth 17, `mrb_rowlock_release` at depth 40 from a reached release, missed); in the last full run `mrb_rowlock` ran out of the 600 s limit then in force beside the tests and two synthesis runs; alone on an idle machine it passed at depth 17 in 631 s, and each proof now has 1,800 s | `make formal` |
| planted faults of the proofs | each fails its proof on its named assertion | 37 of 37 killed (6 of `mrb_dedup`, 15 of the row lock table, 7 of `mrb_tblver`, 2 of `mrb_qsched`, 2 of `mrb_axim_write`, 5 of `mrb_out_credit`) | `make formal` |
| `.ci/run` wall time on 8 cores / CPU time | 30 minutes / 180 CPU minutes | 72.5 minutes / 323.0 CPU minutes (18,739 s user, 638 s system) in the last full run, beside two bottom-up synthesis runs; 42.4 minutes / 199.6 CPU minutes in an earlier full run on a machine with little else running (missed) | `bash .ci/run` under `/usr/bin/time -v` |
| Murphi row protocol model | pass | pass, 8,015,023 states, 26 s | `make model` |
| Murphi cache pipeline model | pass | pass, 45,299 states, under 1 s | `make model` |
| Murphi lock pipeline model | pass | pass, 69,106 states, 1 s | `make model` |

The `mrb_infer` throughput figures above, `big_bag` and `tb_mrb_fetch` were
measured again at seed 1 after the output pool of `mrb_fetch_issue` became a
FIFO. The `mrb_train` figures were measured before that change.

Each unit is synthesized with its parameters from the variant and timed
alone, with inputs arriving at 40% of the period and outputs due at 60%, so
its input and output slacks are against that budget only. The unit run
buffers the netlist for the library limits (`repair_design`) and inserts
delay buffers on the paths that miss hold at BC (`repair_timing -hold`)
before its report and its timing model. The variant is then timed from its
glue netlist with a Liberty timing model of each unit
(`write_timing_model`), which judges every path that crosses units in
context. The `mrb_infer` table below is from one bottom-up run with this
flow, started on the RTL before the timing repairs of `mrb_dedup`,
`mrb_pool`, `mrb_tblver`, `mrb_fetch_job` and `mrb_regs` and resumed
(`SYN_RESUME=1`) on the present RTL, so that every unit whose split design
changed ran again. A unit's figure is that of its last run.

| unit (`mrb_infer`) | setup slack (ps) | register to register (ps) | hold (ps) | cells | area (um2) |
| --- | --- | --- | --- | --- | --- |
| `mrb_cache` | 102.1 | 601.3 | 10.0 | 1,181,456 | 248,443 |
| `mrb_pool` (per port) | 248.8 | 248.8 | 1.3 | 916,336 | 161,690 |
| `mrb_dequant` (per port) | 279.2 | 1,257.0 | 12.1 | 285,796 | 42,766 |
| `mrb_rowlock` | 283.0 | 283.0 | 10.0 | 366,960 | 68,953 |
| `mrb_out` | 160.0 | 482.0 | 10.0 | 235,692 | 31,021 |
| `mrb_fetch_slots` (per pipe) | 267.4 | 267.4 | 18.5 | 229,194 | 30,421 |
| `mrb_fetch_job` | -29.3 (`snap` to `init`) | 861.5 | 5.1 | 123,501 | 17,420 |
| `mrb_tblver` | 108.0 | 822.8 | 8.6 | 109,709 | 15,706 |
| `mrb_fetch_bags` | 446.3 | 820.6 | 10.0 | 77,534 | 14,927 |
| `mrb_dedup` | 392.0 | 1,408.5 | 3.3 | 67,536 | 12,300 |
| `mrb_axim` (per port) | 260.0 | 1,218.1 | 0.7 | 48,015 | 8,169 |
| `mrb_fetch_issue` (per pipe) | 289.1 | 1,171.3 | 5.7 | 38,484 | 10,608 |
| `mrb_regs` | 283.6 | 1,657.6 | 9.2 | 28,470 | 3,813 |
| `mrb_qsched` | 156.5 | 1,028.7 | 2.8 | 17,237 | 2,074 |
| `mrb_infer` whole, from the unit models | 248.8 (paths across units 422.2) | 248.8 | 0.7 | 5,245,858 | 922,217 |

The whole of `mrb_infer` meets setup and hold from the unit models, and its
constraint check is clean, but `make synth VARIANT=infer` fails on the port
budget of `mrb_fetch_job` (Known issues). The worst setup path across units,
at +422.2 ps, runs from an input to an output through `mrb_regs` (`apb_req`
to `apb_rsp`), and the `fill_done_valid` paths from `mrb_cache` into
`mrb_dedup` follow at +427.9 ps. The worst hold slack, +0.7 ps, is inside
`mrb_axim`, and the glue analysis alone has +4.7 ps. The first run took
8,051 s and the resumed one 2,314 s, on a machine shared with other builds.

The `mrb_train` table below is from one bottom-up run of
`make synth VARIANT=train` on the present RTL, with two units at a time,
which took 9,760 s on a machine shared with test runs. Every unit but
`mrb_fetch_job` meets its budget. The whole variant meets setup
(+209.8 ps, inside `mrb_fetch_slots`) and hold (+0.7 ps, inside
`mrb_axim`) from the unit models, and its worst path across units, at
+372.5 ps, runs from the `start` outputs of `mrb_fetch_job` into
`mrb_fetch_bags`.

| unit (`mrb_train`) | setup slack (ps) | register to register (ps) | hold (ps) | cells | area (um2) |
| --- | --- | --- | --- | --- | --- |
| `mrb_cache` | 102.1 | 601.3 | 10.0 | 1,181,329 | 248,351 |
| `mrb_pool` (per port) | 224.6 | 224.6 | 1.3 | 914,722 | 161,729 |
| `mrb_optim` | 184.5 | 327.9 | 1.4 | 691,698 | 131,543 |
| `mrb_rowlock` | 323.7 | 348.6 | 10.0 | 371,673 | 69,417 |
| `mrb_out` | 262.4 | 287.2 | 10.0 | 332,671 | 42,620 |
| `mrb_dequant` (per port) | 279.2 | 1,257.0 | 12.1 | 285,796 | 42,766 |
| `mrb_fetch_slots` (per pipe) | 209.8 | 209.8 | 18.5 | 231,375 | 30,555 |
| `mrb_tblver` | 67.1 | 607.2 | 5.1 | 162,968 | 22,874 |
| `mrb_fetch_job` | -148.5 (`snap` to `first_bad_q`) | 753.3 | 4.5 | 142,948 | 20,320 |
| `mrb_axim` (per port) | 125.7 | 1,140.2 | 0.7 | 80,449 | 13,868 |
| `mrb_fetch_bags` | 399.1 | 733.6 | 10.0 | 77,700 | 14,893 |
| `mrb_dedup` | 392.0 | 1,408.5 | 3.3 | 67,536 | 12,301 |
| `mrb_fetch_issue` (per pipe) | 289.1 | 1,171.3 | 5.7 | 38,484 | 10,608 |
| `mrb_regs` | 154.8 | 1,219.4 | 9.2 | 36,574 | 4,985 |
| `mrb_qsched` | 121.6 | 1,060.6 | 2.8 | 17,166 | 2,060 |
| `mrb_train` whole, from the unit models | 209.8 (paths across units 372.5) | 209.8 | 0.7 | 6,186,028 | 1,088,665 |

Deterministic order rose from 65% to 86% between two full runs, with no
change aimed at the reorder window. The changes in between were the
round-robin arbiter holding its grant until it advances (the row pickers of
`mrb_fetch` use it), the arbiter and scheduler picks built from the shared
encoder, the scheduler's level wait and the pool's pickers on the shared
encoder. Which of them raised the figure was not isolated. The window monitor
of `perf_determ_bf16` now shows about 60 heads in flight per port, 43 of them
without a window entry, and 107 rows in flight, where a run before these
changes showed about 7.5 heads without an entry.

The `mrb_fp_add` and `mrb_fp_mul` figures were measured before the latest
changes to those units and were not repeated. `make model` took 36 s for
all three models on 8 threads. The unit synthesis figures take 40% of the clock period as the
delay outside each input and each output, so a path from an input to an
output has 500 ps inside the unit. Arrival-order vectors are checked against
the error bound and deterministic vectors and optimizer rows bit for bit in
every top-level test.

## Known issues

- `sched_change` and `sched_weights` simulate about 290,000 to 390,000
  cycles of their measuring windows and are the longest runs. In the last
  full run `sched_change` took 519 s on `mrb_train`, under the 1,800 s
  wall-clock limit of each test.
- One queue forms its bags at about 0.31 rows per cycle at the target
  traffic, so a lone queue cannot fill the ports. The specification promises
  priority and weights only while every queue of a level has its next bag
  formed.
- `sched_priority` checks the slot kept for each queue with no bag in
  flight and the slots left to the others, but not strict priority between
  levels. A lower level may take a bag whenever the next bag of every
  higher-level queue is not formed, and the specification bounds neither
  forming nor the time from a dispatch to its first row read, so the ports
  cannot tell a priority inversion from a late offsets read. In seed 1 on
  `mrb_infer` the level 2 queue held five bags at once while level 3 still
  had bags to dispatch, in a stretch where the level 3 offsets for bags 221
  to 236 returned at cycle 33,866. Strict priority is checked decision by
  decision only in `tb_mrb_qsched`.
- The optimizer misses its rate after two attempts: 0.096 / 0.093 / 0.106 /
  0.105 rows per cycle (FP32 SGD, FP32 Adagrad, BF16 SGD, BF16 Adagrad) at
  dimension 128 with 400-cycle memory in `tb_mrb_optim`, against about 0.25
  (FP32) and 0.5 (BF16) that two ports carry. The gradient channel and the
  engine take 16 elements per cycle (0.125 rows per cycle at dimension 128),
  and 128 tickets and 96 lock entries held across the lock wait, a read and
  a write bound it near 0.1. At the top level (`optim_rate`, a window of
  320 rows per case after 80 rows of warm-up while lookups run on another
  table) it is at least 0.0351 / 0.0344 / 0.0393 / 0.0393 with 32-bit
  offsets and indices and the paced lookups, and at least 0.0237 in every
  case with 64-bit ones, against floors of 0.082 / 0.080 / 0.093 / 0.092
  (the unit figures less 10%), and is a known failure. The Measured
  results give each width and lookup load apart, with the conditions of
  the stimulus. Each lower bound is 5% below the lowest rate of 200 runs
  (seeds 1 to 200) under its row's conditions. With 32-bit offsets and
  indices that puts it 3.3 to 4.4 standard deviations of those runs below
  their mean. With 64-bit ones the rates gather just above 0.025 (medians
  0.0263 to 0.0265) with a tail up to 0.034, and each bound lies 0.0013
  below the lowest run. The bounds come from a sample of the
  stimulus, not from a proof, and say nothing of other conditions:
  another pool or order of the lookups, another lookup table size, more
  entries per segment, other forward bags or rows of the gradient job, and
  other memory latencies were not run. The lookup load changes the rates
  little, and why 64-bit offsets and indices cost about a third was not
  traced. As CI runs it, the test draws the gradient job's widths from
  the seed, and seed 1 gave 0.0407 / 0.0409 / 0.0319 / 0.0314 in the
  last full run. The optimizer space kept for queues with no segment in
  it also lowers the rate, because with 16 queues some are always idle
  and 8 blocks of each ring stay free. Measured on an instrumented run:
  a lock is acknowledged 640 to 770 cycles after its header, because it waits for
  every read checked before it to deliver at 400-cycle latency, against
  about 50 cycles in the unit bench. The 64-row gradient ring and the 32-row
  FP32 row ring are held across that wait, so gradient headers wait for
  ring space about half the time in the SGD cases, which caps it near
  0.05. One gradient queue also gets only one bag per 21 to 33 cycles from
  fetch (the header in flight, one bag formed at a time per queue). A
  release invalidates only the lines of its row (5.9 cycles on average in
  `tb_mrb_cache`, 21 before). Every lookup posted beside the optimizer
  completes with its vectors checked.
- Gradient bags of one queue are dispatched one at a time, 0.125 bags per
  cycle against 0.25 for lookup bags (`tb_mrb_fetch`). A pipelined version
  failed the unit test and was not landed.
- The next job's descriptor is prefetched but its first offsets are not, so a
  stream of one-bag jobs on one queue costs about 860 cycles per job with
  400-cycle reads (`job_stream`, which passes its bound of 928). This is a
  miss after two attempts at reading the first offsets ahead. Both failed
  `tb_mrb_fetch` and were taken out, the second on the 70,000-entry gradient
  segment, whose rows were not all issued. Reading one descriptor ahead only
  would have brought two jobs to about three memory latencies, not one. A job
  of `mrb_train` completes on its record's B response, so its cost also grows
  with the write latency.
- `mrb_rowlock` picks the next release to invalidate round robin, so at most
  127 other invalidations go ahead of a pending release, but no unit case of
  its own drives the traffic that starved a release under the old
  lowest-first pick, and no check counts the invalidations ahead of a
  release. The grant pick is still lowest entry first, with no stated or
  tested bound.
- Optimizer ring space is taken in blocks of four beats, so a narrow row
  fills a whole block. At dimension 16 each port's row ring holds 64 rows
  instead of 256 and the gradient ring 128 instead of 512, which binds below
  the 128 tickets only when most rows use one port.
- A gradient bag leaves `mrb_out` only once its whole optimizer need is
  free, and the output arbiter skips it meanwhile. A queue with segments in
  the optimizer never takes the kept space of an FP32 row of dimension 512,
  but a narrow queue with none can, each time its last segment finishes, so
  the wait of a wide queue beside several narrow queues still has no stated
  bound. `grad_wide_narrow` runs that mix, but its two narrow queues keep
  only 60 to 66 rows in the optimizer, so the wide queue there never needs
  the kept space.
- A gradient segment is charged at most 131,071 rows by the scheduler, so
  weighted shares are approximate for longer segments.
- In `mrb_train`, `mrb_out` holds a queue's `job_end` until its record's B
  response, and the next job end of that queue waits in `mrb_fetch`
  meanwhile, so the jobs of one queue complete at least one record write
  latency apart. The job ends of other queues pass it.
- One output buffer serves both ports, so a stalled port stalls the other
  port's vectors.
- At `MrbLayoutCfg` an FP32 segment of dimension 512 never fits its row
  ring, and its two optimizer tickets cannot be kept for each of four
  queues, so the waiting segments of two queues stop the gradient jobs of
  the others until a release. Up to 768 held reads re-enter after a
  release ahead of new reads of that port, so new reads can wait up to 768
  cycles. The eleven-read bound after a park is derived from the pipeline
  stages in the microarchitecture and checked by `mrb_rowlock_slot_bound`
  in simulation, where the top-level tests reach at most 5.
- Bags parked on a lock slow the bags of other queues on their pipe for the
  whole lock, although they do not stop them. Deterministic bags beside 113
  parked deterministic bags took 1,481 to 3,029 cycles each at 400-cycle
  memory in `lock_order_window`, against 546 to 715 in arrival order, and
  the documents show that parked rows of FP32 dimension 512 can hold a
  pipe's whole reorder window, leaving other deterministic bags one row per
  memory latency. A large parked bag also keeps the index chunks it read
  ahead (up to 64 of a pipe's 128), leaving the other bags of its pipe one
  chunk of eight indices at a time. The specification gives no rate for
  bags beside a lock, and neither case has a test of its own.
- The write intake of `mrb_axim` takes one run at a time, so a client that
  stalled in the middle of a run would block the other clients. No client
  does so today.
- The unit models judge a unit input at the ideal input slew of the
  constraints, so a setup slack across units can be optimistic by the slew
  of a weak glue driver, 12 to 40 ps in a comparison with a flat run of a
  small netlist and up to 20 ps on `mrb_fetch_slots`.
- The ASAP7 RAM macros need 50 ps of hold at their pins, more than the
  20 ps port hold budget, so an input or a flop that reaches a macro pin
  through little logic needs delay buffers. The unit runs of `make synth`
  insert them before placement, and the layout flow repairs hold again
  after the clock tree. The budget gives no credit for a unit's own clock
  tree, so hold repair after the clock tree inserted 1,230 buffers in
  `mrb_fetch_slots` (8.3% of its area) and 140 in `mrb_qsched`.
- The interface specification gives no bound on how long RREADY stays low.
  It falls only while the port's four-beat input buffer is full, and a bound
  would need a proof over every consumer of the returning beats.
- In `mrb_train` the vector of a bag stopped by `SHAPE_CHANGE` onto a larger
  dimension is written at `output + b * S` with the S of the job's first bag,
  so it runs past its own S bytes and can run past an array sized for the
  old dimension. The specification states this.
- A job on a table number that a build lacks is tested in `tb_mrb_fetch` at
  8 tables, with the fetch unit driving a real `mrb_tblver`, not at the top
  level, because every top-level testbench is built at 64 tables.
- `make synth` fails. `mrb_fetch_job` misses its port budget on paths from
  the table snapshot (`snap`) into its `init` and `bag` outputs and its stop
  registers, by 29.3 ps in `mrb_infer` and by 148.5 ps in `mrb_train`
  (after two repairs: the descriptor read pick is registered, and the
  descriptor check moved into `mrb_tblver`, which returns its result beside
  the snapshot). An output stage after the check met timing but left
  `sched_wait_full` with 117 to 118 bags in flight against its floor of 120,
  and was taken out. Every other unit of both variants meets its budget,
  and both variants meet setup and hold whole from the unit models.
- `make synth VARIANT=x SYN_RESUME=1` keeps a unit whose split design is
  unchanged, comparing the two designs as sorted lines with private names,
  the instance suffix of shared module names and port positions left out. A
  change confined to the wiring between private nets could pass that
  comparison. The figures of the unit tables come from runs resumed in this
  way.
- The netlists of the unit timing runs drive a high-fanout net through a
  chain of buffers of about ten loads each, with no timing repair before
  placement, so a select that fans out to hundreds of loads in one cycle
  loses several hundred picoseconds there. `mrb_fetch_job` and `mrb_qsched`
  select by one-hot copies of a grant for this reason.
- `make pnr` fails. At the reduced sizes of `MrbLayoutCfg` most units stay
  over the 20,000-cell limit of a layout, because their size comes from the
  64 lanes and 512-bit beats of a pipe or from per-queue ports (cell counts
  after synthesis: `mrb_dedup` 20,487, `mrb_fetch_job` 29,007, `mrb_axim`
  47,386, `mrb_fetch_issue` 61,755, `mrb_rowlock` 66,315, `mrb_fetch_bags`
  69,375, `mrb_cache` 170,852, `mrb_out` 196,023, `mrb_dequant` 198,710,
  `mrb_optim` 372,825, `mrb_pool` 628,374, measured before the last RTL
  changes of `mrb_dedup`, `mrb_pool` and `mrb_fetch_job`). The limit stays
  at 20,000 because no layout between 20,000 and 40,000 cells has finished
  here, and detailed routing of small units has taken 3 to 6 GB. With the
  present flow `mrb_qsched` and `mrb_layout_rams` pass every check, and
  `mrb_fetch_slots` passed with the flow before the clock pin rule. The
  layouts of `mrb_regs` and `mrb_tblver` were stopped by the out-of-memory
  killer of the shared machine in detailed routing, and `mrb_regs`,
  `mrb_tblver`, `mrb_fetch_job` and `mrb_dedup` have not been laid out on
  the present RTL. The hierarchical flow (`make pnr-blocks`) has laid out
  the lane block of `mrb_dequant` (0 DRC, +491.5 / +1,041.4 ps setup,
  +8.7 / +7.8 ps hold), but the layout of `mrb_dequant` with its 64 lane
  blocks as macros failed at global routing with congestion, and with one
  level of blocks `mrb_fetch_issue` (40,081 cells left in the unit),
  `mrb_cache` (58,477), `mrb_out` (76,766), `mrb_optim` (51,354) and
  `mrb_pool` (155,539) stay over 40,000 cells. The figures are in the
  implementation manual (Layout results, Hierarchical layout).
- The synthesized netlist has run in the top-level testbench only one unit
  at a time, for `mrb_qsched` and `mrb_regs` of `mrb_infer`, on the RTL
  before the last change of `mrb_regs` (`make gates-top`). The whole
  netlist of a variant has not been simulated, nor any unit above 28,379
  cells. `mrb_cache`, `mrb_rowlock` and `mrb_optim` cannot be replaced by
  their netlists, because the testbench reads signals inside them.
- Each queue whose segments wait for a locked row may have taken its first
  waiting segment out of the space kept in the optimizer. While segments of
  several queues wait, another queue's gradient job is sure to go on only if
  those first segments and its own fit together in the kept space of an
  FP32 row of dimension 512 (up to seven waiting queues when every segment
  takes one unit of 256 bytes, as FP32 rows of dimension 64 or less do).
  The specification states this limit, and `lock_grad_queues` runs two
  waiting queues at dimension 16.
- A second update of a row places its lock only after the first one's
  release has gone out, so back-to-back updates of one row each wait for a
  lock drain of their own instead of one placed in advance.
- The retire watermark can trail a dying version by a few cycles, because
  dead count entries are unlinked one per cycle.
- `mrb_core.sv` is over the 600-line guideline by count, but nearly all of it
  is port connections and declarations.
- A test stopped by the wall-clock limit writes no coverage data. A unit
  bench stopped by `$fatal` writes none either (the top-level testbench
  writes its data from an exit callback). `make coverage` fails on missing
  data, except for a known failure, which it names and leaves out.
- The proofs cover `mrb_qsched` (open descriptor reads counted from its
  ports), the write side of `mrb_axim`, `mrb_tblver` (two release lanes, one
  version per snapshot, snapshot descriptor, with the descriptor RAMs
  modelled in the harness), `mrb_rr_arb` and `mrb_out_credit`, by
  induction, with reset in the first cycle only. The `mrb_out_credit` harness
  keeps the optimizer's space in a model of its own, so the proof does not
  reach the RTL of `mrb_optim`. There the same rule is checked in simulation
  only (`mrb_optim_credit_room`, `mrb_optim_grad_blocks`,
  `mrb_optim_row_blocks`, and `mrb_optim_credit_full` in the `mrb_train`
  testbench). `mrb_dedup` (each request leaves once, intact, within a
  bound) is bounded at depth 13 in `make formal`, and its depth-14 run of
  `make formal-deep` has not been run to the end (a depth-15 trial passed
  steps 0 to 13 in 5.5 minutes). Its induction fails from an unreachable
  state in which the follower entries in use are on no list, and closing it
  needs invariants over the follower lists (each entry on exactly one list,
  no cycle), which are not written. The `mrb_tblver` retire-at-zero property
  is bounded at depth 10. Its strengthened induction (`make formal-deep`)
  passed the base case and was stopped undecided after 10 minutes. The row
  lock table (`mrb_rowlock` with its check, hold, order and release units,
  four entries with a host share of 2) is bounded at depth 17 from reset.
  The release run (`mrb_rowlock_release`, two entries, a host share of 1,
  one row) starts from a host lock of the row that holds a read and is
  released at step 26, with every input free from step 27 to depth 40. It
  reaches the re-entry of the held read and a second grant of the row, and
  its two planted faults of the re-entry path are caught, but it covers only
  states reached from that start, and no optimizer release with reads held.
  `mrb_rowlock_blocked_no_pass` covers a request checked against a blocking
  lock; a request behind a queued lock of the same row is covered by the
  drain checks instead. Weighted fairness has no proof.
- Each pipe keeps its held reads in `mrb_rowlock_hold` (770 entries, a list
  per lock and a free list). The bound of twelve held reads per slot rests on
  the eleven-read lag of `mrb_fetch` after a park, which only the assertion
  `mrb_rowlock_slot_bound` checks, and the lock proof does not assume it.
  Sizing every slot for that lag triples the pool, its RAM and the flop
  tables of next pointers and owners over the 258 entries of the three-read
  bound, and the free entries move to a RAM FIFO. The lock proof runs with
  the flop FIFO of small pools, so the RAM free list is checked in simulation
  only.
  The park and unpark outputs are not checked by the proof. The lock proof
  uses four held reads per pipe, below the sizing rule, and with two rows
  never refuses a host lock at the full share.
- `sched_wait_full` holds every accumulator slot not kept for an idle queue
  with long bags, so its bound on the level wait is checked with few
  decisions. It passed on `mrb_infer` with the count that runs while every
  slot is in use, and failed without it.
- Lowest-set-bit picks use the shared encoder `mrb_prio_enc` in
  `mrb_rr_arb`, `mrb_qsched`, `mrb_tblver`, `mrb_pool`, `mrb_out`, the row
  lock units and the optimizer's ticket picks.
- The Murphi row protocol model still models one lock at a time. It took
  26 s on 8 threads, and 587 s once on a loaded machine, over the 300 s
  limit of `make model`. The lock
  pipeline model covers several locks in flight, the insert bypass, ghosts
  and overlapped drains at cycle level, but not the host relock at the
  share, the hold queue's layout or two pipes.
- `patch_evict` locks the row only while the memory holds a read of another
  row of the same full set, which makes an eviction likely, but the ports
  cannot show which line is the victim.
- The dedup checker bound into the testbenches no longer checks that a token
  leaves on its own pipe, which the earlier harness did.
- A review of the lock engine and the accumulator copies from the documents
  alone left cases that are settled only in the documents (design review,
  Review of the lock engine and the copies): the microarchitecture does not
  yet spell out the fold's handling of a lone word and of a zero row, or
  that `done` follows the last written beat. The directed tests `max_zero`,
  `fold_lone`, `mean_copies` and `slot_reuse` run these cases.
- The review of the cache's tag pin stage, the pool's row counts and the
  configured sizes (design review, Tag pin stage, row counts and configured
  sizes) showed no failing case but left open questions on the cache: whether
  an invalidation read holds off a tag write in the next cycle, when
  `fill_done` comes against the drain of its tag write, what a lookup does
  with a way busy in its hit stage, and whether a reservation is seen by the
  victim choice one cycle later. No test aims at these cases, and the Murphi
  cache pipeline model has not been updated for the pin stage, the write
  grant rule or the busy cycle.
- In `tb_mrb_fetch` the long gradient job without a planted fault builds its
  last offset below the one before, so it always ends at its third bag with
  `BAD_OFFSETS` once the 70,000-entry segment has issued. The bench expects that
  error, so its fault-free long job checks the segment but not a clean end.
  The phase's limit is 4,000,000 cycles, because a table of four-beat rows
  issues the segment at about 32 cycles per entry.
- `sched_wait_full` prints a misleading figure after the wait bound when a
  bag is read before any slot turns over. Its check is not affected.
- The last full run of `.ci/run` took 42.4 minutes of wall time, over the
  aim of 30 minutes, and 199.6 CPU minutes (11,685 s user, 288 s system),
  over the aim of 180. Short test runs shared the machine with it for about
  five minutes. Its steps took: lint 294 s, elab 102 s, proofs and their
  planted faults 689 s, unit tests 672 s, `mrb_infer` tests 1,354 s,
  `mrb_train` tests 1,354 s, mutants 1,870 s and coverage 3 s, several of
  them at once. On a 2-core machine 200 CPU minutes is about 100
  minutes, under CI's 120-minute limit, but CI was not run on 2 cores.
