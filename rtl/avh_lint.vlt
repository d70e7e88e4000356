`verilator_config
// The package holds constants shared with the testbench, the register header
// check and later units; not every build uses each of them.
lint_off -rule UNUSEDPARAM -file "*/avh_pkg.sv"
// The reset synchronizer's flops are set asynchronously and released on the
// clock, which is the purpose of that module.
lint_off -rule SYNCASYNCNET -file "*/avh_reset_sync.sv"
// The group-by package holds constants shared with the testbench, the
// register header check and the units; not every unit uses each of them. The
// router configuration it derives takes every field but the turn limit.
lint_off -rule UNUSEDPARAM -file "*/avh_gb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/avh_gb_pkg.sv" -match "*avh_gb_router_cfg*"
