../../../rtl/fdsp_pkg.sv
../../../rtl/fdsp_issue_if.sv
../../../rtl/fdsp_opnd_if.sv
../../../rtl/fdsp_wport_if.sv
../../../rtl/fdsp_decode.sv
../../../rtl/fdsp_fp_lane.sv
../../../rtl/fdsp_fp_unit.sv
../../../rtl/fdsp_fp_unit_checker.sv
-F ../common/common.f
../../tests/cases/fp_vectors/fdsp_fp_vectors_pkg.sv
fdsp_fp_tb.sv
