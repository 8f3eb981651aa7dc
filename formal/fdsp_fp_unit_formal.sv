// Binary32 pipe latency harness

module fdsp_fp_unit_formal
  import fdsp_pkg::*;
#(
    parameter slot_e SLOT = SLOT_L1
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
    input logic [1:0] fpcr_rm
);

  fdsp_issue_if issue ();
  fdsp_opnd_if opnd ();
  fdsp_wport_if wp_fp ();
  dec_t [PACKET_UNITS-1:0] e1_dec;
  logic [3:0] fp_flags;
  logic is_fp;
  logic issue_write;

  // Drive the free packets, their decode and the operands
  fdsp_formal_issue u_issue (.*);

  fdsp_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fdsp_fp_unit #(
      .SLOT(SLOT)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue.unit),
      .opnd(opnd.unit),
      .wp_fp(wp_fp.src),
      .fpcr_rm(fpcr_rm),
      .fp_flags(fp_flags)
  );

  assign is_fp = ls_is_fp_op(e1_pkt.uop[SLOT].instr[F_OP_LO+:8]);
  assign issue_write = e1_pkt.valid && e1_pkt.uop[SLOT].valid && e1_pred[SLOT] && !e1_kill && is_fp;

  // Take the decoder's word that every binary32 instruction has a destination
  decoded_destination :
  assume property (@(posedge clk) !(e1_pkt.uop[SLOT].valid && is_fp) || e1_dec[SLOT].wr.en);

  fdsp_latency_checker #(
      .LATENCY(LAT_FP)
  ) u_latency (
      .clk(clk),
      .rst_n(rst_n),
      .stall(stall),
      .issue_write(issue_write),
      .issue_reg(e1_dec[SLOT].wr.reg_num),
      .res_valid(wp_fp.res.valid),
      .res_reg(wp_fp.res.reg_num)
  );

endmodule
