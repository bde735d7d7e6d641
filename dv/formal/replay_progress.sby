[options]
mode prove
depth 42
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS ag_pkg.sv ag_ram_1p.sv ag_replay_rx.sv ag_replay.sv ag_fv_replay.sv --top ag_fv_replay -G SeqWidth=3 -G Window=2 -G Progress=1 -G Steady=1 -G Rtt=8 -G NakTimer=16 -G Timeout=32 -G Bound=40
prep -top ag_fv_replay

[files]
rtl/ag_pkg.sv
rtl/ag_assert.svh
rtl/ag_ram_1p.sv
rtl/ag_replay_rx.sv
rtl/ag_replay.sv
dv/formal/ag_fv_replay.sv
