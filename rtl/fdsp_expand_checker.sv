// Expansion checker

module fdsp_expand_checker (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic take_ready,
    input logic take_sid,
    input logic take_retire,
    input logic [1:0] both_valid,
    input logic [1:0] retire_ahead,
    input logic [1:0] first_valid,
    input logic [1:0] second_valid
);

  // The refill decided ahead of DP's window agrees with DP
  a_retire_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && take_ready && both_valid[take_sid] |-> take_retire == retire_ahead[take_sid]);

  // A stream's second expanded packet never stands without its first
  a_first_filled_first :
  assert property (@(posedge clk) disable iff (!rst_n) (second_valid & ~first_valid) == '0);

endmodule

bind fdsp_expand fdsp_expand_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .take(fe.take),
    .take_ready(fe.take_ready),
    .take_sid(take_sid),
    .take_retire(fe.take_retire),
    .both_valid({both_valid[1], both_valid[0]}),
    .retire_ahead({retire_ahead[1], retire_ahead[0]}),
    .first_valid({pos_valid[1][first_q[1]], pos_valid[0][first_q[0]]}),
    .second_valid({pos_valid[1][!first_q[1]], pos_valid[0][!first_q[0]]})
);
