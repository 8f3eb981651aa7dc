// Stall checker of the E1 packet and the due target

module fdsp_stall_checker
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    input packet_t e1_pkt,
    input logic tgt_due
);

  logic valid_q;
  logic stall_q;
  packet_t pkt_q;
  logic tgt_due_q;

  always_ff @(posedge clk) begin
    valid_q   <= rst_n;
    stall_q   <= stall;
    pkt_q     <= e1_pkt;
    tgt_due_q <= tgt_due;
  end

`ifdef FORMAL
  stall_holds_packet :
  assert property (@(posedge clk) !rst_n || !(valid_q && stall_q) ||
      e1_pkt == pkt_q && tgt_due == tgt_due_q);
`else
  stall_holds_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && stall_q |-> e1_pkt == pkt_q && tgt_due == tgt_due_q);
`endif

endmodule
