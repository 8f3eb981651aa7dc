// Francolin-DSP execute cluster

module fdsp_cluster
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [31:9] boot_addr,

    // Program fetch
    output logic pf_req_valid,
    input logic pf_req_ready,
    output logic [31:5] pf_req_addr,
    input logic pf_rsp_valid,
    output logic pf_rsp_ready,
    input logic [255:0] pf_rsp_data,

    // Data port A
    output logic da_req,
    input logic da_gnt,
    output logic da_we,
    output logic [31:3] da_addr,
    output logic [7:0] da_be,
    output logic [63:0] da_wdata,
    input logic da_rvalid,
    input logic [63:0] da_rdata,

    // Data port B
    output logic db_req,
    input logic db_gnt,
    output logic db_we,
    output logic [31:3] db_addr,
    output logic [7:0] db_be,
    output logic [63:0] db_wdata,
    input logic db_rvalid,
    input logic [63:0] db_rdata,

    input logic l1d_stall,

    // Interrupts
    input logic [NUM_IRQ-1:0] irq,
    input logic nmi
);

  // Interfaces between units
  fdsp_fbuf_if fbuf ();
  fdsp_fe_if fe ();
  fdsp_issue_if issue ();
  fdsp_dpctl_if dpctl ();
  fdsp_rfrd_if rfrd_a ();
  fdsp_rfrd_if rfrd_b ();
  fdsp_ctl_if ctl_l1 ();
  fdsp_ctl_if ctl_s1 ();
  fdsp_ctl_if ctl_l2 ();
  fdsp_ctl_if ctl_s2 ();
  fdsp_lsq_if lsq_a ();
  fdsp_lsq_if lsq_b ();
  fdsp_dmem_if dmem_a ();
  fdsp_dmem_if dmem_b ();
  fdsp_acc_if acc_m1 ();
  fdsp_acc_if acc_m2 ();

  // Operands, one per unit slot
  fdsp_opnd_if opnd_l1 ();
  fdsp_opnd_if opnd_s1 ();
  fdsp_opnd_if opnd_m1 ();
  fdsp_opnd_if opnd_d1 ();
  fdsp_opnd_if opnd_l2 ();
  fdsp_opnd_if opnd_s2 ();
  fdsp_opnd_if opnd_m2 ();
  fdsp_opnd_if opnd_d2 ();

  // Write ports of side A
  fdsp_wport_if wp_a_l ();
  fdsp_wport_if wp_a_s ();
  fdsp_wport_if wp_a_lf ();
  fdsp_wport_if wp_a_sf ();
  fdsp_wport_if wp_a_m ();
  fdsp_wport_if wp_a_d ();
  fdsp_wport_if wp_a_ld ();

  // Write ports of side B
  fdsp_wport_if wp_b_l ();
  fdsp_wport_if wp_b_s ();
  fdsp_wport_if wp_b_lf ();
  fdsp_wport_if wp_b_sf ();
  fdsp_wport_if wp_b_m ();
  fdsp_wport_if wp_b_d ();
  fdsp_wport_if wp_b_ld ();

  logic sat_mode;
  logic [3:0] sat_event;
  logic [1:0] m_sat_event;
  logic [XLEN-1:0] amr;
  logic [FPCR_RM_W-1:0] fpcr_rm;
  logic [5:0][FP_FLAGS_W-1:0] fp_flags;
  logic [1:0] lsq_stall;
  logic [1:0] rf_internal_error;

  // Flat data ports
  assign da_req = dmem_a.req;
  assign da_we = dmem_a.we;
  assign da_addr = dmem_a.addr;
  assign da_be = dmem_a.be;
  assign da_wdata = dmem_a.wdata;
  assign dmem_a.gnt = da_gnt;
  assign dmem_a.rvalid = da_rvalid;
  assign dmem_a.rdata = da_rdata;

  assign db_req = dmem_b.req;
  assign db_we = dmem_b.we;
  assign db_addr = dmem_b.addr;
  assign db_be = dmem_b.be;
  assign db_wdata = dmem_b.wdata;
  assign dmem_b.gnt = db_gnt;
  assign dmem_b.rvalid = db_rvalid;
  assign dmem_b.rdata = db_rdata;

  // .L units read no control register
  assign ctl_l1.rd_data = '0;
  assign ctl_l2.rd_data = '0;

  // Fetch and expansion
  fdsp_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .boot_addr(boot_addr),
      .pf_req_valid(pf_req_valid),
      .pf_req_ready(pf_req_ready),
      .pf_req_addr(pf_req_addr),
      .pf_rsp_valid(pf_rsp_valid),
      .pf_rsp_ready(pf_rsp_ready),
      .pf_rsp_data(pf_rsp_data),
      .fbuf(fbuf.fetch)
  );

  fdsp_expand u_expand (
      .clk(clk),
      .rst_n(rst_n),
      .fbuf(fbuf.px),
      .fe(fe.fe)
  );

  // Dispatch and pipeline control
  fdsp_dispatch u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .fe(fe.dp),
      .issue(issue.dp),
      .dpctl(dpctl.dp)
  );

  fdsp_pipe_ctrl u_pipe_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .boot_addr(boot_addr),
      .issue(issue.ctrl),
      .dpctl(dpctl.ctrl),
      .ctl_s1(ctl_s1.ctrl),
      .ctl_s2(ctl_s2.ctrl),
      .sat_mode(sat_mode),
      .sat_event(sat_event),
      .m_sat_event(m_sat_event),
      .amr(amr),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags),
      .lsq_stall(lsq_stall),
      .l1d_stall(l1d_stall),
      .rf_internal_error(rf_internal_error),
      .irq(irq),
      .nmi(nmi)
  );

  // Decode each unit slot in DC
  dec_t [PACKET_UNITS-1:0] dc_dec;
  dec_t [PACKET_UNITS-1:0] e1_dec;

  for (genvar i = 0; i < PACKET_UNITS; i++) begin : g_decode
    fdsp_decode #(
        .SLOT(slot_e'(i))
    ) u_decode (
        .clk(clk),
        .rst_n(rst_n),
        .stall(issue.stall),
        .kill(issue.e1_kill),
        .uop(issue.dc_pkt.uop[i]),
        .dc_dec(dc_dec[i]),
        .e1_dec(e1_dec[i])
    );
  end

  assign issue.dc_dec = dc_dec;
  assign issue.e1_dec = e1_dec;

  // Register files and operand routing
  fdsp_regfile u_regfile_a (
      .clk(clk),
      .rst_n(rst_n),
      .stall(issue.stall),
      .wp_l(wp_a_l.dst),
      .wp_s(wp_a_s.dst),
      .wp_lf(wp_a_lf.dst),
      .wp_sf(wp_a_sf.dst),
      .wp_m(wp_a_m.dst),
      .wp_d(wp_a_d.dst),
      .wp_ld(wp_a_ld.dst),
      .rd(rfrd_a.rf),
      .internal_error(rf_internal_error[0])
  );

  fdsp_regfile u_regfile_b (
      .clk(clk),
      .rst_n(rst_n),
      .stall(issue.stall),
      .wp_l(wp_b_l.dst),
      .wp_s(wp_b_s.dst),
      .wp_lf(wp_b_lf.dst),
      .wp_sf(wp_b_sf.dst),
      .wp_m(wp_b_m.dst),
      .wp_d(wp_b_d.dst),
      .wp_ld(wp_b_ld.dst),
      .rd(rfrd_b.rf),
      .internal_error(rf_internal_error[1])
  );

  fdsp_operand_route u_route (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.route),
      .rf_a(rfrd_a.route),
      .rf_b(rfrd_b.route),
      .wp_a_l(wp_a_l.dst),
      .wp_a_s(wp_a_s.dst),
      .wp_a_lf(wp_a_lf.dst),
      .wp_a_sf(wp_a_sf.dst),
      .wp_a_m(wp_a_m.dst),
      .wp_a_d(wp_a_d.dst),
      .wp_a_ld(wp_a_ld.dst),
      .wp_b_l(wp_b_l.dst),
      .wp_b_s(wp_b_s.dst),
      .wp_b_lf(wp_b_lf.dst),
      .wp_b_sf(wp_b_sf.dst),
      .wp_b_m(wp_b_m.dst),
      .wp_b_d(wp_b_d.dst),
      .wp_b_ld(wp_b_ld.dst),
      .op_l1(opnd_l1.route),
      .op_s1(opnd_s1.route),
      .op_m1(opnd_m1.route),
      .op_d1(opnd_d1.route),
      .op_l2(opnd_l2.route),
      .op_s2(opnd_s2.route),
      .op_m2(opnd_m2.route),
      .op_d2(opnd_d2.route),
      .acc_m1(acc_m1.route),
      .acc_m2(acc_m2.route)
  );

  // .L and .S units
  fdsp_ls_unit #(
      .SLOT(SLOT_L1),
      .IS_S(1'b0)
  ) u_l1 (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_l1.unit),
      .wp_int(wp_a_l.src),
      .ctl(ctl_l1.sunit),
      .sat_mode(sat_mode),
      .sat_event(sat_event[0])
  );

  fdsp_ls_unit #(
      .SLOT(SLOT_S1),
      .IS_S(1'b1)
  ) u_s1 (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_s1.unit),
      .wp_int(wp_a_s.src),
      .ctl(ctl_s1.sunit),
      .sat_mode(sat_mode),
      .sat_event(sat_event[1])
  );

  fdsp_ls_unit #(
      .SLOT(SLOT_L2),
      .IS_S(1'b0)
  ) u_l2 (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_l2.unit),
      .wp_int(wp_b_l.src),
      .ctl(ctl_l2.sunit),
      .sat_mode(sat_mode),
      .sat_event(sat_event[2])
  );

  fdsp_ls_unit #(
      .SLOT(SLOT_S2),
      .IS_S(1'b1)
  ) u_s2 (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_s2.unit),
      .wp_int(wp_b_s.src),
      .ctl(ctl_s2.sunit),
      .sat_mode(sat_mode),
      .sat_event(sat_event[3])
  );

  // Binary32 pipes of the .L and .S units
  fdsp_fp_unit #(
      .SLOT(SLOT_L1)
  ) u_l1_fp (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_l1.unit),
      .wp_fp(wp_a_lf.src),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags[0])
  );

  fdsp_fp_unit #(
      .SLOT(SLOT_S1)
  ) u_s1_fp (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_s1.unit),
      .wp_fp(wp_a_sf.src),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags[1])
  );

  fdsp_fp_unit #(
      .SLOT(SLOT_L2)
  ) u_l2_fp (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_l2.unit),
      .wp_fp(wp_b_lf.src),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags[2])
  );

  fdsp_fp_unit #(
      .SLOT(SLOT_S2)
  ) u_s2_fp (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_s2.unit),
      .wp_fp(wp_b_sf.src),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags[3])
  );

  // .M units
  fdsp_m_unit #(
      .SLOT(SLOT_M1)
  ) u_m1 (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_m1.unit),
      .wp_m(wp_a_m.src),
      .acc(acc_m1.m),
      .sat_mode(sat_mode),
      .sat_event(m_sat_event[0]),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags[4])
  );

  fdsp_m_unit #(
      .SLOT(SLOT_M2)
  ) u_m2 (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd_m2.unit),
      .wp_m(wp_b_m.src),
      .acc(acc_m2.m),
      .sat_mode(sat_mode),
      .sat_event(m_sat_event[1]),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags[5])
  );

  // .D units and load/store queues
  fdsp_d_unit #(
      .SLOT(SLOT_D1)
  ) u_d1 (
      .clk  (clk),
      .rst_n(rst_n),
      .amr  (amr),
      .issue(issue.unit),
      .opnd (opnd_d1.unit),
      .wp_d (wp_a_d.src),
      .lsq  (lsq_a.d)
  );

  fdsp_d_unit #(
      .SLOT(SLOT_D2)
  ) u_d2 (
      .clk  (clk),
      .rst_n(rst_n),
      .amr  (amr),
      .issue(issue.unit),
      .opnd (opnd_d2.unit),
      .wp_d (wp_b_d.src),
      .lsq  (lsq_b.d)
  );

  fdsp_lsq u_lsq_a (
      .clk(clk),
      .rst_n(rst_n),
      .stall(issue.stall),
      .lsq(lsq_a.lsq),
      .mem(dmem_a.master),
      .wp_ld(wp_a_ld.src),
      .stall_req(lsq_stall[0])
  );

  fdsp_lsq u_lsq_b (
      .clk(clk),
      .rst_n(rst_n),
      .stall(issue.stall),
      .lsq(lsq_b.lsq),
      .mem(dmem_b.master),
      .wp_ld(wp_b_ld.src),
      .stall_req(lsq_stall[1])
  );

endmodule
