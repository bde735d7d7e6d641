[options]
mode prove
depth 3
timeout 120

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS ag_axi_track.sv ag_fv_axi_track.sv --top ag_fv_axi_track -G Depth=4
prep -top ag_fv_axi_track

[files]
rtl/ag_assert.svh
rtl/ag_axi_track.sv
dv/formal/ag_fv_axi_track.sv
