[options]
mode prove
depth 1
timeout 2400

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS ag_pkg.sv ag_ram_1r1w.sv ag_rxbuf.sv ag_fv_rxbuf.sv --top ag_fv_rxbuf -G Entries=8 -G Classes=3
prep -flatten -top ag_fv_rxbuf
memory_map
opt -full
splitcells
opt_clean

[files]
rtl/ag_pkg.sv
rtl/ag_assert.svh
rtl/ag_ram_1r1w.sv
rtl/ag_rxbuf.sv
dv/formal/ag_fv_rxbuf.sv
