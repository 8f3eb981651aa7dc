../../../rtl/fdsp_pkg.sv
../../../rtl/fdsp_fbuf_if.sv
../../../rtl/fdsp_fe_if.sv
../../../rtl/fdsp_fetch.sv
../../../rtl/fdsp_expand.sv
../../../rtl/fdsp_fetch_checker.sv
../../../rtl/fdsp_expand_checker.sv
../../tb/fdsp_tb_pkg.sv
../../tb/fdsp_l1p_model.sv
fdsp_fe_tb.sv
