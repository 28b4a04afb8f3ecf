`verilator_config

// Build constants of both builds and frame-layout constants live in one
// package; each build uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/nsk_pkg.sv"

// The unpack functions take the whole frame for readability at the call
// sites and ignore its header and CRC bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/nsk_pkg.sv" -match "*'frame'*"

// Scheduled updates carry the full 48-bit frame count for software and
// status; each transmit lane keeps only the low LANE_COUNT_W bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/nsk_eq_if.sv" -match "*'frame'*"

// Every transmit lane gets its own copy of the time bundle, carrying its own
// phase register, and reads only phase and the low frame count bits. The
// central units read the master bundle, whose phase no lane reads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/nsk_time_if.sv"

// The receive lane follows the steps themselves and does not read busy
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/nsk_step_if.sv" -match "*'busy'*"
