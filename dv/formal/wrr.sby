[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS ag_wrr.sv ag_fv_wrr.sv --top ag_fv_wrr -G Num=3 -G WeightW=2
prep -top ag_fv_wrr

[files]
rtl/ag_assert.svh
rtl/ag_wrr.sv
dv/formal/ag_fv_wrr.sv
