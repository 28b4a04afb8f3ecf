`verilator_config

// Build constants of both builds and frame-layout constants live in one
// package; each build uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/nsk_pkg.sv"
