// Write collision checkers for every register

module fdsp_collision_checkers
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic kill,
    input packet_t dc_pkt,
    input packet_t e1_pkt,
    input dec_t [PACKET_UNITS-1:0] dc_dec,
    input dec_t [PACKET_UNITS-1:0] e1_dec,
    input logic [PACKET_UNITS-1:0] e1_pred
);

  for (genvar r = 0; r < 2 * NUM_REGS; r++) begin : g_reg
    fdsp_collision_checker u_checker (
        .clk(clk),
        .rst_n(rst_n),
        .stall(stall),
        .kill(kill),
        .dc_pkt(dc_pkt),
        .e1_pkt(e1_pkt),
        .dc_dec(dc_dec),
        .e1_dec(e1_dec),
        .e1_pred(e1_pred),
        .watch_side(r[5]),
        .watch_num(r[4:0])
    );
  end

endmodule
