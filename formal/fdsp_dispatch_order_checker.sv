// Dispatch slot accounting checker

module fdsp_dispatch_order_checker
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic flush,
    input logic take,
    input logic [3:0] take_count,
    input slot_t [PACKET_UNITS-1:0] window,
    input packet_t dc_pkt
);

  logic [PACKET_UNITS-1:0] valids;
  logic [PACKET_UNITS-1:0] pbits;
  logic [PACKET_UNITS-1:0] closes;
  logic nine_chained;
  logic whole;
  logic [3:0] extent;
  logic [PACKET_UNITS-1:0] in_packet;
  logic conflict_free;

  logic issued_q;
  logic idle_q;
  logic stalled_q;
  slot_t [PACKET_UNITS-1:0] window_q;
  logic [PACKET_UNITS-1:0] in_packet_q;
  logic conflict_free_q;
  packet_t dc_pkt_q;
  logic packet_matches;
  logic dc_empty;

  function automatic logic [PACKET_UNITS-1:0] low_mask(input int unsigned count);
    return PACKET_UNITS'((1 << count) - 1);
  endfunction

  // Find where the packet ends
  always_comb begin
    for (int i = 0; i < PACKET_UNITS; i++) begin
      valids[i] = window[i].valid;
      pbits[i]  = window[i].pbit;
    end
    for (int i = 0; i < PACKET_UNITS; i++) begin
      closes[i] = (valids | ~low_mask(i + 1)) == '1 && (pbits | ~low_mask(i)) == '1 && !pbits[i];
    end
  end

  assign nine_chained = &valids && &pbits;
  assign whole = |closes || nine_chained;

  always_comb begin
    extent = nine_chained ? 4'(PACKET_UNITS) : 4'd0;
    in_packet = nine_chained ? '1 : '0;
    for (int i = 0; i < PACKET_UNITS; i++) begin
      if (closes[i]) begin
        extent = 4'(i + 1);
        in_packet = low_mask(i + 1);
      end
    end
  end

  // Mark packets whose instructions each have a unit of their own
  always_comb begin
    conflict_free = 1'b1;
    for (int i = 0; i < PACKET_UNITS; i++) begin
      for (int j = 0; j < i; j++) begin
        if (in_packet[i] && in_packet[j] && !window[i].pd.is_nop && !window[j].pd.is_nop &&
            window[i].pd.side == window[j].pd.side && window[i].pd.unit == window[j].pd.unit) begin
          conflict_free = 1'b0;
        end
      end
    end
  end

  // Remember what was taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q  <= 1'b0;
      idle_q    <= 1'b0;
      stalled_q <= 1'b0;
    end else begin
      issued_q  <= take && !flush;
      idle_q    <= !stall && (!take || flush);
      stalled_q <= stall;
    end
  end

  always_ff @(posedge clk) begin
    window_q <= window;
    in_packet_q <= in_packet;
    conflict_free_q <= conflict_free;
    dc_pkt_q <= dc_pkt;
  end

  // Compare the DC packet with the slots taken
  always_comb begin
    logic found;
    packet_matches = dc_pkt.valid && dc_pkt.addr == window_q[0].addr;
    for (int i = 0; i < PACKET_UNITS; i++) begin
      if (in_packet_q[i] && !window_q[i].pd.is_nop && conflict_free_q) begin
        if (!(dc_pkt.uop[{window_q[i].pd.side, window_q[i].pd.unit}].valid &&
              dc_pkt.uop[{window_q[i].pd.side, window_q[i].pd.unit}].instr == window_q[i].instr)) begin
          packet_matches = 1'b0;
        end
        if (window_q[i].pd.unit == UNIT_S &&
            dc_pkt.branch_target[window_q[i].pd.side] != window_q[i].addr + window_q[i].pd.disp) begin
          packet_matches = 1'b0;
        end
      end
    end
    for (int u = 0; u < PACKET_UNITS; u++) begin
      found = 1'b0;
      for (int i = 0; i < PACKET_UNITS; i++) begin
        if (in_packet_q[i] && !window_q[i].pd.is_nop &&
            {window_q[i].pd.side, window_q[i].pd.unit} == 3'(u) &&
            dc_pkt.uop[u].instr == window_q[i].instr) begin
          found = 1'b1;
        end
      end
      if (dc_pkt.uop[u].valid && !found) packet_matches = 1'b0;
    end
  end

  always_comb begin
    dc_empty = 1'b1;
    for (int u = 0; u < PACKET_UNITS; u++) begin
      if (dc_pkt.uop[u].valid) dc_empty = 1'b0;
    end
  end

`ifdef FORMAL
  takes_whole_packet :
  assert property (@(posedge clk) !rst_n || !take || whole && take_count == extent);

  takes_in_issue_cycle :
  assert property (@(posedge clk) !rst_n || !take || !stall);

  taken_slots_issue :
  assert property (@(posedge clk) !rst_n || !issued_q || packet_matches);

  nothing_untaken_issues :
  assert property (@(posedge clk) !rst_n || !idle_q || dc_empty);

  dc_holds_in_stall :
  assert property (@(posedge clk) !rst_n || !stalled_q || dc_pkt == dc_pkt_q);
`else
  takes_whole_packet :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> whole && take_count == extent);

  takes_in_issue_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !stall);

  taken_slots_issue :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q |-> packet_matches);

  nothing_untaken_issues :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q |-> dc_empty);

  dc_holds_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stalled_q |-> dc_pkt == dc_pkt_q);
`endif

endmodule
