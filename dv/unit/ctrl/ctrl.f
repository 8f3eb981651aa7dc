../../../rtl/fdsp_pkg.sv
../../../rtl/fdsp_fe_if.sv
../../../rtl/fdsp_issue_if.sv
../../../rtl/fdsp_dpctl_if.sv
../../../rtl/fdsp_ctl_if.sv
../../../rtl/fdsp_dispatch.sv
../../../rtl/fdsp_pipe_ctrl.sv
../../../rtl/fdsp_decode.sv
../../../rtl/fdsp_dispatch_checker.sv
../../../rtl/fdsp_pipe_ctrl_checker.sv
-F ../common/common.f
fdsp_ctrl_tb_pkg.sv
fdsp_ctrl_tb.sv
