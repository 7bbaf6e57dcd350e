`verilator_config

// The Python testbench reads and drives the harness signals only, so the
// design below keeps its signals private and fully optimized.
public_flat_rw -module "sm_tb" -var "*"

// COUNTING
// The checkers are left out of the figures, and sm_bch is counted by its
// own testbench only.
coverage_off -file "*/rtl/checkers/*"
coverage_off -file "*/rtl/sm_bch*"
