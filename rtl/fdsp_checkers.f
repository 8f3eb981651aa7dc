fdsp_fetch_checker.sv
fdsp_expand_checker.sv
fdsp_dispatch_checker.sv
fdsp_pipe_ctrl_checker.sv
fdsp_regfile_checker.sv
fdsp_operand_route_checker.sv
fdsp_ls_unit_checker.sv
fdsp_fp_unit_checker.sv
fdsp_m_unit_checker.sv
fdsp_lsq_checker.sv
