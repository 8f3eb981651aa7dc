../rtl/fdsp_l1d_pkg.sv
../rtl/fdsp_l1d_cfg_if.sv
../rtl/fdsp_l1d_reg_if.sv
../rtl/fdsp_l1d_mpu_if.sv
../rtl/fdsp_l1d_fault_if.sv
../rtl/fdsp_l1d_seq_if.sv
../rtl/fdsp_l1d_line_if.sv
../rtl/fdsp_l1d_tag_seq_if.sv
../rtl/fdsp_l1d_sched_if.sv
../rtl/fdsp_l1d_bank_if.sv
../rtl/fdsp_l1d_tag_port_if.sv
../rtl/fdsp_l1d_data.sv
../rtl/fdsp_l1d_bank_arb.sv
../rtl/fdsp_l1d_port.sv
../rtl/fdsp_l1d_mpu.sv
../rtl/fdsp_l1d_regs.sv
../rtl/fdsp_l1d_maint.sv
../rtl/fdsp_l1d_wqueue.sv
../rtl/fdsp_l1d_miss.sv
../rtl/fdsp_l1d.sv
fdsp_formal_reset.sv
fdsp_l1d_ram_model.sv
fdsp_l1d_tags_model.sv
fdsp_l1d_order_checker.sv
fdsp_l1d_formal.sv
