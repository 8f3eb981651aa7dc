// Formal properties bound into the cluster for simulation

bind fdsp_dispatch fdsp_dispatch_order_checker u_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .flush(dpctl.flush),
    .take(fe.take),
    .valids(present),
    .instr(window_word),
    .addr(slot_addr),
    .dc_pkt(issue.dc_pkt)
);

bind fdsp_ls_unit fdsp_latency_checker #(
    .LATENCY(fdsp_pkg::LAT_INT)
) u_latency_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .issue_write(issue.e1_pkt.valid && issue.e1_pkt.uop[SLOT].valid && issue.e1_pred[SLOT] &&
                 !issue.e1_kill && issue.e1_dec[SLOT].wr.en &&
                 !fdsp_pkg::ls_is_fp_op(
        issue.e1_pkt.uop[SLOT].instr[fdsp_pkg::F_OP_LO+:8]
    )),
    .issue_reg(issue.e1_dec[SLOT].wr.reg_num),
    .res_valid(wp_int.res.valid),
    .res_reg(wp_int.res.reg_num)
);

bind fdsp_fp_unit fdsp_latency_checker #(
    .LATENCY(fdsp_pkg::LAT_FP)
) u_latency_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .issue_write(issue.e1_pkt.valid && issue.e1_pkt.uop[SLOT].valid && issue.e1_pred[SLOT] &&
                 !issue.e1_kill && fdsp_pkg::ls_is_fp_op(
        issue.e1_pkt.uop[SLOT].instr[fdsp_pkg::F_OP_LO+:8]
    )),
    .issue_reg(issue.e1_dec[SLOT].wr.reg_num),
    .res_valid(wp_fp.res.valid),
    .res_reg(wp_fp.res.reg_num)
);

bind fdsp_m_unit fdsp_latency_checker #(
    .LATENCY(fdsp_pkg::LAT_MUL)
) u_latency_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .issue_write(issue.e1_pkt.valid && issue.e1_pkt.uop[SLOT].valid && issue.e1_pred[SLOT] &&
                 !issue.e1_kill && issue.e1_dec[SLOT].wr.en),
    .issue_reg(issue.e1_dec[SLOT].wr.reg_num),
    .res_valid(wp_m.res.valid),
    .res_reg(wp_m.res.reg_num)
);

bind fdsp_d_unit fdsp_latency_checker #(
    .LATENCY(fdsp_pkg::LAT_INT)
) u_latency_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .issue_write(issue.e1_pkt.valid && issue.e1_pkt.uop[SLOT].valid && issue.e1_pred[SLOT] &&
                 !issue.e1_kill && (issue.e1_dec[SLOT].mem ?
                 issue.e1_dec[SLOT].wr_base.en : issue.e1_dec[SLOT].wr.en)),
    .issue_reg(issue.e1_dec[SLOT].mem ? issue.e1_dec[SLOT].wr_base.reg_num :
               issue.e1_dec[SLOT].wr.reg_num),
    .res_valid(wp_d.res.valid),
    .res_reg(wp_d.res.reg_num)
);

bind fdsp_d_unit fdsp_commit_checker u_commit_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .kill(issue.e1_kill),
    .e1_valid(issue.e1_pkt.valid),
    .uop_valid(issue.e1_pkt.uop[SLOT].valid),
    .pred(issue.e1_pred[SLOT]),
    .mem(issue.e1_dec[SLOT].mem),
    .access_valid(lsq.valid)
);

bind fdsp_lsq fdsp_latency_checker #(
    .LATENCY(fdsp_pkg::LAT_LOAD)
) u_latency_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(stall),
    .issue_write(lsq.valid && !lsq.store),
    .issue_reg(lsq.dst),
    .res_valid(wp_ld.res.valid),
    .res_reg(wp_ld.res.reg_num)
);

bind fdsp_lsq fdsp_access_checker u_access_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(stall),
    .access_valid(lsq.valid),
    .access_store(lsq.store),
    .access_type(lsq.mem_type),
    .access_addr(lsq.addr),
    .access_block_mask(lsq.block_mask),
    .req(mem.req),
    .gnt(mem.gnt),
    .we(mem.we),
    .addr(mem.addr)
);

bind fdsp_pipe_ctrl fdsp_entry_checker u_entry_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .kill(issue.e1_kill),
    .e1_pkt(issue.e1_pkt),
    .br_valid({ctl_s2.br_valid, ctl_s1.br_valid}),
    .br_kind({ctl_s2.br_kind, ctl_s1.br_kind}),
    .tgt_due(dpctl.tgt_due),
    .flush(dpctl.flush),
    .redirect(dpctl.redirect),
    .redirect_addr(dpctl.redirect_addr),
    .irq_state(ctl_view[fdsp_pkg::CR_IRQS]),
    .nmi_state(ctl_view[fdsp_pkg::CR_NRQS])
);

bind fdsp_pipe_ctrl fdsp_stall_checker u_stall_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .e1_pkt(issue.e1_pkt),
    .tgt_due(dpctl.tgt_due)
);

bind fdsp_pipe_ctrl fdsp_control_checker u_control_checker_s1 (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .kill(issue.e1_kill),
    .redirect(dpctl.redirect),
    .redirect_addr(dpctl.redirect_addr),
    .e1_addr(issue.e1_pkt.addr),
    .rd_num(ctl_s1.rd_num),
    .rd_data(ctl_s1.rd_data)
);

bind fdsp_pipe_ctrl fdsp_control_checker u_control_checker_s2 (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .kill(issue.e1_kill),
    .redirect(dpctl.redirect),
    .redirect_addr(dpctl.redirect_addr),
    .e1_addr(issue.e1_pkt.addr),
    .rd_num(ctl_s2.rd_num),
    .rd_data(ctl_s2.rd_data)
);

bind fdsp_pipe_ctrl fdsp_collision_checkers u_collision_checkers (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .kill(issue.e1_kill),
    .dc_pkt(issue.dc_pkt),
    .e1_pkt(issue.e1_pkt),
    .dc_dec(issue.dc_dec),
    .e1_dec(issue.e1_dec),
    .e1_pred(issue.e1_pred)
);
