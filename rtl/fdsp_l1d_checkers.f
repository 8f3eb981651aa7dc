fdsp_l1d_port_checker.sv
fdsp_l1d_bank_arb_checker.sv
fdsp_l1d_miss_checker.sv
fdsp_l1d_regs_checker.sv
fdsp_l1d_top_checker.sv
