[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS ag_pkg.sv ag_msg_fifo.sv ag_time_release.sv ag_fv_time_release.sv --top ag_fv_time_release -G Depth=4
prep -top ag_fv_time_release

[files]
rtl/ag_pkg.sv
rtl/ag_assert.svh
rtl/ag_msg_fifo.sv
rtl/ag_time_release.sv
dv/formal/ag_fv_time_release.sv
