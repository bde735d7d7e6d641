`verilator_config
// The assertion macros sample rst_ni in disable iff, which Verilator reports as a synchronous use of an
// asynchronous reset. No logic is involved.
lint_off -rule SYNCASYNCNET
// Package constants serve every unit and the testbenches, so not every build uses each of them.
lint_off -rule UNUSEDPARAM -file "*/ag_pkg.sv"
