../../../rtl/fdsp_pkg.sv
../../../rtl/fdsp_issue_if.sv
../../../rtl/fdsp_opnd_if.sv
../../../rtl/fdsp_wport_if.sv
../../../rtl/fdsp_decode.sv
../../../rtl/fdsp_dmem_if.sv
../../../rtl/fdsp_lsq_if.sv
../../../rtl/fdsp_d_unit.sv
../../../rtl/fdsp_lsq.sv
../../../rtl/fdsp_lsq_checker.sv
-F ../common/common.f
fdsp_ldst_tb_pkg.sv
fdsp_ldst_mem_model.sv
fdsp_ldst_tb.sv
fdsp_ldst_tb_side_b.sv
