# The faulty reset value reaches only the R ready flag, which the miter M28.sv covers from reset together with
# the receive buffer that reads it. Here the flag is taken off the ports, so that eqy compares every other net.
[gold]
delete -port ag_axi_sub/r_class_ready_o
opt_clean

[gate]
delete -port ag_axi_sub/r_class_ready_o
opt_clean
