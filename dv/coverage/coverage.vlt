`verilator_config

// Only the design is counted. The testbenches and the RAM macro models are left without counters, which also
// keeps the instrumented build close to the plain one in speed.
coverage_off -file "*dv/*"

// A counted ?: arm becomes a statement of its own, so Verilator can no longer split this struct by field and
// reports the read of has_data in the assignment of data as a loop. The fields do not depend on each other.
lint_off -rule UNOPTFLAT -file "*rtl/ag_coh_class.sv" -lines 110
