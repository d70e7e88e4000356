`verilator_config
// The package holds constants shared with the testbench, the register header
// check and later units; not every build uses each of them.
lint_off -rule UNUSEDPARAM -file "*/avh_pkg.sv"
// The reset synchronizer's flops are set asynchronously and released on the
// clock, which is the purpose of that module.
lint_off -rule SYNCASYNCNET -file "*/avh_reset_sync.sv"
