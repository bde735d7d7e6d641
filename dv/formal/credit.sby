[options]
mode prove
depth 1
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS ag_pkg.sv ag_credit_tx.sv ag_credit_rx.sv ag_fv_credit.sv --top ag_fv_credit -G Entries=256 -G Active=73
prep -flatten -top ag_fv_credit
opt -full
opt_dff -sat
opt -full
opt_dff -sat
opt_clean

[files]
rtl/ag_pkg.sv
rtl/ag_assert.svh
rtl/ag_credit_tx.sv
rtl/ag_credit_rx.sv
dv/formal/ag_fv_credit.sv
