`verilator_config

// Each harness starts from the initial value of its first-step flag, which
// is the only reset a proof has, and drives the unit's asynchronous reset
// from it.
lint_off -rule PROCASSINIT -file "*formal/*_formal.sv"
lint_off -rule SYNCASYNCNET -file "*formal/*_formal.sv"

// A harness that takes one unit of the chunk table leaves the table's other
// constants in the shared package unused.
lint_off -rule UNUSEDPARAM -file "*rtl/sm_chunk_pkg.sv"

// The log harnesses take one module of the log pages, which leaves the
// other constants of the log package unused.
lint_off -rule UNUSEDPARAM -file "*rtl/sm_admin_log_pkg.sv"
