-F ../../rtl/fdsp_l1d.f
-F ../../rtl/fdsp_l1d_checkers.f
+incdir+tests
+incdir+.
../tb/fdsp_tb_pkg.sv
fdsp_l1d_ref_pkg.sv
fdsp_l1d_port_driver.sv
fdsp_l1d_shm_model.sv
fdsp_l1d_tb.sv
