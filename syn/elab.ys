# whole design, RAM macros kept as black boxes
read_slang -f rtl/ag_top.f dv/models/fakeregfile_128x64.sv dv/models/fakeram7_128x64.sv --top ag_top -DSYNTHESIS --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeram7_128x64
hierarchy -check -top ag_top
proc
flatten
opt_clean

# no latch, no loop, no undriven or multiply driven net
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat
