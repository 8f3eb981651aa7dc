-F ../../rtl/fdsp_cluster.f
-F ../../rtl/fdsp_checkers.f
-F ../../rtl/fdsp_l1d.f
-F ../../rtl/fdsp_l1d_checkers.f
+incdir+../tests
+incdir+../tb
+incdir+../l1d
../tests/cases/fp_vectors/fdsp_fp_vectors_pkg.sv
../tb/fdsp_asm_pkg.sv
../tb/fdsp_tb_pkg.sv
../tb/fdsp_ref_model.sv
../tests/fdsp_tests_pkg.sv
../tb/fdsp_monitor.sv
../tb/fdsp_monitor_bind.sv
../tb/fdsp_l1p_model.sv
../tb/fdsp_irq_source.sv
../l1d/fdsp_l1d_ref_pkg.sv
../l1d/fdsp_l1d_shm_model.sv
fdsp_sys_tests_pkg.sv
fdsp_sys_tb.sv
