fdsp_l1d_pkg.sv
fdsp_l1d_cfg_if.sv
fdsp_l1d_reg_if.sv
fdsp_l1d_mpu_if.sv
fdsp_l1d_fault_if.sv
fdsp_l1d_seq_if.sv
fdsp_l1d_line_if.sv
fdsp_l1d_tag_seq_if.sv
fdsp_l1d_sched_if.sv
fdsp_l1d_bank_if.sv
fdsp_l1d_tag_port_if.sv
fdsp_ram_sp.sv
fdsp_l1d_data.sv
fdsp_l1d_tags.sv
fdsp_l1d_bank_arb.sv
fdsp_l1d_port.sv
fdsp_l1d_mpu.sv
fdsp_l1d_regs.sv
fdsp_l1d_maint.sv
fdsp_l1d_wqueue.sv
fdsp_l1d_miss.sv
fdsp_l1d.sv
