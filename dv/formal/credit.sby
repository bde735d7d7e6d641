[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS ag_pkg.sv ag_credit_tx.sv ag_credit_rx.sv ag_fv_credit.sv --top ag_fv_credit -G Entries=256
prep -flatten -top ag_fv_credit

[files]
rtl/ag_pkg.sv
rtl/ag_assert.svh
rtl/ag_credit_tx.sv
rtl/ag_credit_rx.sv
dv/formal/ag_fv_credit.sv
