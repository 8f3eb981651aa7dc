[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top fdsp_fe_formal -F rtl/fdsp_cluster.f formal/fdsp_formal_reset.sv formal/fdsp_fe_order_checker.sv formal/fdsp_fe_formal.sv
prep -flatten -top fdsp_fe_formal

[files]
rtl ../rtl
formal/fdsp_formal_reset.sv fdsp_formal_reset.sv
formal/fdsp_fe_order_checker.sv fdsp_fe_order_checker.sv
formal/fdsp_fe_formal.sv fdsp_fe_formal.sv
