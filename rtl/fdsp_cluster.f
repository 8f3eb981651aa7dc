fdsp_pkg.sv
fdsp_fbuf_if.sv
fdsp_fe_if.sv
fdsp_issue_if.sv
fdsp_dpctl_if.sv
fdsp_rfrd_if.sv
fdsp_ctl_if.sv
fdsp_lsq_if.sv
fdsp_dmem_if.sv
fdsp_opnd_if.sv
fdsp_acc_if.sv
fdsp_wport_if.sv
fdsp_fetch.sv
fdsp_expand.sv
fdsp_dispatch.sv
fdsp_pipe_ctrl.sv
fdsp_decode.sv
fdsp_regfile.sv
fdsp_operand_route.sv
fdsp_ls_lanes.sv
fdsp_ls_unit.sv
fdsp_fp_lane.sv
fdsp_fp_unit.sv
fdsp_m_tile.sv
fdsp_m_steer.sv
fdsp_m_reduce.sv
fdsp_m_fit.sv
fdsp_m_fp_unpack.sv
fdsp_m_fp.sv
fdsp_m_unit.sv
fdsp_d_unit.sv
fdsp_lsq.sv
fdsp_cluster.sv
