# The faulty reset value reaches only the R ready flag and its output, which the miter M28.sv covers from
# reset. Every other net is compared here.
[match ag_axi_sub]
gold-nomatch r_class_ready_q
gate-nomatch r_class_ready_q
gold-nomatch r_class_ready_o
gate-nomatch r_class_ready_o
