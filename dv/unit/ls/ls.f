../../../rtl/fdsp_pkg.sv
../../../rtl/fdsp_issue_if.sv
../../../rtl/fdsp_opnd_if.sv
../../../rtl/fdsp_wport_if.sv
../../../rtl/fdsp_decode.sv
../../../rtl/fdsp_ctl_if.sv
../../../rtl/fdsp_ls_lanes.sv
../../../rtl/fdsp_ls_unit.sv
../../../rtl/fdsp_ls_unit_checker.sv
-F ../common/common.f
fdsp_ls_model_pkg.sv
fdsp_ls_tb.sv
