// Free issue stage of the unit harnesses

module fdsp_formal_issue
  import fdsp_pkg::*;
(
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
    output dec_t [PACKET_UNITS-1:0] e1_dec,
    fdsp_issue_if issue,
    fdsp_opnd_if opnd
);

  dec_t [PACKET_UNITS-1:0] dc_dec;

  assign issue.stall = stall;
  assign issue.dc_pkt = dc_pkt;
  assign issue.e1_pkt = e1_pkt;
  assign issue.e1_pred = e1_pred;
  assign issue.e1_kill = e1_kill;

  // Decode the free packets as DC does
  fdsp_packet_decode u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .dc_pkt(dc_pkt),
      .e1_pkt(e1_pkt),
      .dc_dec(dc_dec),
      .e1_dec(e1_dec)
  );

  assign issue.dc_dec = dc_dec;
  assign issue.e1_dec = e1_dec;
  assign opnd.src1 = src1;
  assign opnd.src2 = src2;
  assign opnd.src3 = src3;

endmodule
