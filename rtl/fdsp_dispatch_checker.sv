// Dispatch checker

module fdsp_dispatch_checker
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic hold,
    input logic flush,
    input logic redirect,
    input logic tgt_due,
    input logic take,
    input logic take_tgt,
    input logic take_retire,
    input logic [3:0] take_ptr,
    input logic [4:0] take_ptr_sum,
    input logic [3:0] first_count,
    input logic [3:0] second_count,
    input logic second_valid,
    input logic [PACKET_UNITS-1:0][31:0] slot_addr,
    input logic [PACKET_UNITS-1:0] member,
    input logic [PACKET_UNITS-1:0] closes,
    input logic chained_nine,
    input logic available,
    input packet_t dc_pkt
);

  logic [31:0] last_addr;
  logic [31:0] last_addr_q;
  logic follows_q;
  logic ordered;

  // Find the last slot of the packet taken now
  always_comb begin
    last_addr = slot_addr[0];
    ordered   = 1'b1;
    for (int i = 1; i < PACKET_UNITS; i++) begin
      if (member[i]) begin
        last_addr = slot_addr[i];
        if (slot_addr[i] <= slot_addr[i-1]) ordered = 1'b0;
      end
    end
  end

  // Track the end of the previous packet of the current stream
  always_ff @(posedge clk) begin
    if (!rst_n || redirect) begin
      follows_q   <= 1'b0;
      last_addr_q <= '0;
    end else if (take) begin
      follows_q   <= 1'b1;
      last_addr_q <= last_addr;
    end
  end

  take_unstalled :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !stall && !hold);

  available_matches_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    available == (|closes || chained_nine));

  take_whole_packet :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> |closes || chained_nine);

  take_target_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_tgt == tgt_due);

  due_target_built :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_due && !stall && !hold |-> take);

  slots_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ordered);

  packets_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && !take_tgt && follows_q |-> slot_addr[0] > last_addr_q);

  // A packet never reaches past the second expanded packet
  retire_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> take_retire == (32'(take_ptr_sum) >= 32'(first_count)));

  pointer_in_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && !take_retire |-> take_ptr < first_count);

  pointer_in_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && take_retire && second_valid |-> take_ptr <= second_count);

  expanded_packets_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    second_valid |-> second_count >= 4'(PACKET_UNITS) && first_count >= 4'(PACKET_UNITS));

  flush_unstalled :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !stall);

  stall_holds_dc :
  assert property (@(posedge clk) disable iff (!rst_n) stall |=> $stable(dc_pkt));

endmodule

bind fdsp_dispatch fdsp_dispatch_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .hold(dpctl.hold),
    .flush(dpctl.flush),
    .redirect(dpctl.redirect),
    .tgt_due(dpctl.tgt_due),
    .take(fe.take),
    .take_tgt(fe.take_tgt),
    .take_retire(fe.take_retire),
    .take_ptr(fe.take_ptr),
    .take_ptr_sum(end_index),
    .first_count(first_count),
    .second_count(second_count),
    .second_valid(second_valid),
    .slot_addr(slot_addr),
    .member(member),
    .closes(closes),
    .chained_nine(chained_nine),
    .available(available),
    .dc_pkt(issue.dc_pkt)
);
