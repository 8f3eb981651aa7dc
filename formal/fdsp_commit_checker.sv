// Memory access commit checker

module fdsp_commit_checker (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic kill,
    input logic e1_valid,
    input logic uop_valid,
    input logic pred,
    input logic mem,
    input logic access_valid
);

  logic committed;

  assign committed = !stall && !kill && e1_valid && uop_valid && pred && mem;

`ifdef FORMAL
  access_only_when_committed :
  assert property (@(posedge clk) !rst_n || access_valid == committed);
`else
  access_only_when_committed :
  assert property (@(posedge clk) disable iff (!rst_n) access_valid == committed);
`endif

endmodule
