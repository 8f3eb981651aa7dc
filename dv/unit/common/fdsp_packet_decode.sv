// Packet decode for unit testbenches

module fdsp_packet_decode
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input packet_t dc_pkt,
    input packet_t e1_pkt,
    output dec_t [PACKET_UNITS-1:0] dc_dec,
    output dec_t [PACKET_UNITS-1:0] e1_dec
);

  // Decode each packet in its own decoder, held so that only its DC output is used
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

endmodule
