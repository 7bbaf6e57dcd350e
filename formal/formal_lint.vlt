`verilator_config

// Each harness starts from the initial value of its first-step flag, which
// is the only reset a proof has, and drives the unit's asynchronous reset
// from it.
lint_off -rule PROCASSINIT -file "*formal/*_formal.sv"
lint_off -rule SYNCASYNCNET -file "*formal/*_formal.sv"
