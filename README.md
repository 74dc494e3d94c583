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
| `mrb_infer` | AR and R | AXI4-Stream with completion records | being built |
| `mrb_train` | AR, R, AW, W, B | vectors and records in memory, optimizer | not built yet |

## Documents

- `doc/interface.rst`: the specification of ports, registers, formats,
  numerics, errors and ordering.
- `doc/microarchitecture.rst`: the units and the contracts between them.
- `doc/design_review.rst`: faults found in the plan, their fixes, and the
  tests that cover them.
- `sw/mrb_regs.h`: the register map and the job and record layouts for
  software.

## Running

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped variant, and the register header |
| `make test` | unit tests and top-level tests (`VARIANT=infer`, `SEED=n`, `TEST=name`) |
| `make elab` | Yosys reads the whole design and fails on a latch, a loop, an undriven or a multiply driven net |
| `make model` | the Murphi protocol models (needs the `rumur` package; not run in CI) |

CI runs `bash .ci/run`, which installs what it needs and runs
`make lint test elab`. The waivers of `make lint` are in `rtl/lint.vlt`, each
with its reason.

## Measured results

No figure has been measured yet.

## Known issues

- `mrb_train` is not built, so every training feature is missing and only
  `mrb_infer` is linted, tested and elaborated.
