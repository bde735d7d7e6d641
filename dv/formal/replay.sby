[options]
mode prove
depth 8
timeout 180

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS ag_pkg.sv ag_ram_1p.sv ag_replay_rx.sv ag_replay.sv ag_fv_replay.sv --top ag_fv_replay -G SeqWidth=4 -G Window=4 -G Progress=0 -G Steady=0 -G Rtt=12 -G NakTimer=24 -G Timeout=48
prep -top ag_fv_replay

[files]
rtl/ag_pkg.sv
rtl/ag_assert.svh
rtl/ag_ram_1p.sv
rtl/ag_replay_rx.sv
rtl/ag_replay.sv
dv/formal/ag_fv_replay.sv
