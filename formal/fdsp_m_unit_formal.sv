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
  logic sat_event;
  logic [FP_FLAGS_W-1:0] fp_flags;
  logic issue_write;

  assign issue.stall = stall;
  assign issue.dc_pkt = dc_pkt;
  assign issue.e1_pkt = e1_pkt;
  assign issue.e1_pred = e1_pred;
  assign issue.e1_kill = e1_kill;

  // Decode the free packets as DC does
  dec_t [PACKET_UNITS-1:0] dc_dec;
  dec_t [PACKET_UNITS-1:0] e1_dec;

  for (genvar i = 0; i < PACKET_UNITS; i++) begin : g_decode
    fdsp_decode #(
        .SLOT(slot_e'(i))
    ) u_dc_decode (
        .clk(clk),
        .rst_n(rst_n),
        .stall(1'b1),
        .kill(1'b0),
        .uop(dc_pkt.uop[i]),
        .dc_dec(dc_dec[i]),
        .e1_dec()
    );

    fdsp_decode #(
        .SLOT(slot_e'(i))
    ) u_e1_decode (
        .clk(clk),
        .rst_n(rst_n),
        .stall(1'b1),
        .kill(1'b0),
        .uop(e1_pkt.uop[i]),
        .dc_dec(e1_dec[i]),
        .e1_dec()
    );
  end

  assign issue.dc_dec = dc_dec;
  assign issue.e1_dec = e1_dec;
  assign opnd.src1 = src1;
  assign opnd.src2 = src2;
  assign opnd.src3 = src3;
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
