`verilator_config
// assertions name the reset they sample in disable iff, which Verilator takes for a second reset style
lint_off -rule SYNCASYNCNET
// outputs of shared units that one variant has no use for are left open by name
lint_off -rule PINCONNECTEMPTY
// the package holds constants for every unit and for software, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*/mrb_pkg.sv"
