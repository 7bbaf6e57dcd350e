`verilator_config

// Package constants are shared with the testbench and the register header,
// so not every one has a reader in every build.
lint_off -rule UNUSEDPARAM -file "*rtl/sm_pkg.sv"

// The second synchronizer stage drives the asynchronous resets of the design
// while the first stage feeds it as data. Both sit in one vector.
lint_off -rule SYNCASYNCNET -file "*rtl/common/sm_reset_sync.sv"

// Bound checkers sample each unit's asynchronous reset in their disable
// condition, which Verilator reports on the unit's reset net.
lint_off -rule SYNCASYNCNET -file "*rtl/checkers/*"
