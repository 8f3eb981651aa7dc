+incdir+../../tests/fixtures
../../../rtl/fdsp_pkg.sv
../../../rtl/fdsp_issue_if.sv
../../../rtl/fdsp_opnd_if.sv
../../../rtl/fdsp_wport_if.sv
../../../rtl/fdsp_decode.sv
../../../rtl/fdsp_acc_if.sv
../../../rtl/fdsp_m_tile.sv
../../../rtl/fdsp_m_steer.sv
../../../rtl/fdsp_m_reduce.sv
../../../rtl/fdsp_m_fit.sv
../../../rtl/fdsp_m_fp_unpack.sv
../../../rtl/fdsp_m_fp.sv
../../../rtl/fdsp_m_unit.sv
../../../rtl/fdsp_m_unit_checker.sv
-F ../common/common.f
../../tests/cases/fp_vectors/fdsp_fp_vectors_pkg.sv
fdsp_mul_model_pkg.sv
fdsp_mul_tb.sv
