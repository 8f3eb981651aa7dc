// .L/.S unit latency harness

module fdsp_ls_unit_formal
  import fdsp_pkg::*;
#(
    parameter slot_e SLOT = SLOT_S1,
    parameter logic  IS_S = 1'b1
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
    input logic [31:0] ctl_rd_data,
    input logic sat_mode
);

  fdsp_issue_if issue ();
  fdsp_opnd_if opnd ();
  fdsp_wport_if wp_int ();
  fdsp_ctl_if ctl ();
  dec_t [PACKET_UNITS-1:0] e1_dec;
  logic sat_event;
  logic issue_write;

  // Drive the free packets, their decode and the operands
  fdsp_formal_issue u_issue (.*);

  assign ctl.rd_data = ctl_rd_data;

  fdsp_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fdsp_ls_unit #(
      .SLOT(SLOT),
      .IS_S(IS_S)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd.unit),
      .wp_int(wp_int.src),
      .ctl(ctl.sunit),
      .sat_mode(sat_mode),
      .sat_event(sat_event)
  );

  // Binary32 results leave through the binary32 pipe
  assign issue_write = e1_pkt.valid && e1_pkt.uop[SLOT].valid && e1_pred[SLOT] && !e1_kill &&
      e1_dec[SLOT].wr.en && !ls_is_fp_op(
      e1_pkt.uop[SLOT].instr[F_OP_LO+:8]
  );

  fdsp_latency_checker #(
      .LATENCY(LAT_INT)
  ) u_latency (
      .clk(clk),
      .rst_n(rst_n),
      .stall(stall),
      .issue_write(issue_write),
      .issue_reg(e1_dec[SLOT].wr.reg_num),
      .res_valid(wp_int.res.valid),
      .res_reg(wp_int.res.reg_num)
  );

endmodule
