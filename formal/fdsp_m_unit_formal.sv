// .M unit latency harness

module fdsp_m_unit_formal
  import fdsp_pkg::*;
#(
    parameter slot_e SLOT = SLOT_M1
) (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input packet_t dc_pkt,
    input packet_t e1_pkt,
    input logic [PACKET_UNITS-1:0] e1_pred,
    input logic e1_kill,
    input logic [127:0] src1,
    input logic [127:0] src2,
    input logic [63:0] src3,
    input logic [127:0] acc_data,
    input logic sat_mode,
    input logic [FPCR_RM_W-1:0] fpcr_rm
);

  fdsp_issue_if issue ();
  fdsp_opnd_if opnd ();
  fdsp_wport_if wp_m ();
  fdsp_acc_if acc ();
  dec_t [PACKET_UNITS-1:0] e1_dec;
  logic sat_event;
  logic [FP_FLAGS_W-1:0] fp_flags;
  logic issue_write;

  // Drive the free packets, their decode and the operands
  fdsp_formal_issue u_issue (.*);

  assign acc.data = acc_data;

  fdsp_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fdsp_m_unit #(
      .SLOT(SLOT)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd.unit),
      .wp_m(wp_m.src),
      .acc(acc.m),
      .sat_mode(sat_mode),
      .sat_event(sat_event),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags)
  );

  assign issue_write = e1_pkt.valid && e1_pkt.uop[SLOT].valid && e1_pred[SLOT] && !e1_kill &&
      e1_dec[SLOT].wr.en;

  fdsp_latency_checker #(
      .LATENCY(LAT_MUL)
  ) u_latency (
      .clk(clk),
      .rst_n(rst_n),
      .stall(stall),
      .issue_write(issue_write),
      .issue_reg(e1_dec[SLOT].wr.reg_num),
      .res_valid(wp_m.res.valid),
      .res_reg(wp_m.res.reg_num)
  );

endmodule
