fdsp_formal_reset.sv
fdsp_formal_s_port.sv
../dv/unit/common/fdsp_packet_decode.sv
fdsp_formal_issue.sv
fdsp_latency_checker.sv
fdsp_ls_unit_formal.sv
fdsp_m_unit_formal.sv
fdsp_fp_unit_formal.sv
fdsp_access_checker.sv
fdsp_commit_checker.sv
fdsp_ldst_formal.sv
fdsp_dispatch_order_checker.sv
fdsp_dispatch_formal.sv
fdsp_entry_checker.sv
fdsp_control_checker.sv
fdsp_stall_checker.sv
fdsp_collision_checker.sv
fdsp_pipe_ctrl_formal.sv
