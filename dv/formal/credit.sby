[options]
mode prove
depth 1
timeout 60

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS ag_pkg.sv ag_credit_tx.sv ag_credit_rx.sv ag_fv_credit.sv --top ag_fv_credit -G Classes=3 -G Entries=4 -G Responses=2 -G Codes=4 -G FirstDataCode=3 -G FirstDataClass=2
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
