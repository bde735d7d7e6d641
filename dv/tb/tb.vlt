`verilator_config

// Testbench processes keep their own state in blocking assignments inside clocked blocks
lint_off -rule BLKSEQ -file "*dv/tb/*"

// Class members are written and read through handles, which lint does not follow, and lane and direction
// arguments use only their low bits
lint_off -rule UNDRIVEN -file "*dv/tb/ag_tb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"

// The reference model classes live in the testbench package
lint_off -rule DECLFILENAME -file "*dv/tb/ag_tb_pkg.sv"

// The AXI model is a set of classes included into the testbench package, with fields written through handles
lint_off -rule UNDRIVEN -file "*dv/tb/ag_tb_axi_model.svh"
lint_off -rule DECLFILENAME -file "*dv/tb/ag_tb_axi_model.svh"
