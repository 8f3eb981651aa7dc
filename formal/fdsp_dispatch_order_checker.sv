// Dispatch slot accounting checker

module fdsp_dispatch_order_checker
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic flush,
    input logic take,
    input logic [PACKET_UNITS-1:0] valids,
    input logic [PACKET_UNITS-1:0][31:0] instr,
    input logic [PACKET_UNITS-1:0][31:0] addr,
    input packet_t dc_pkt
);

  logic [PACKET_UNITS-1:0] pbits;
  logic [PACKET_UNITS-1:0] nops;
  logic [PACKET_UNITS-1:0][2:0] units;
  logic [PACKET_UNITS-1:0] closes;
  logic nine_chained;
  logic whole;
  logic [PACKET_UNITS-1:0] in_packet;
  logic conflict_free;

  logic issued_q;
  logic idle_q;
  logic stalled_q;
  logic [PACKET_UNITS-1:0][31:0] instr_q;
  logic [PACKET_UNITS-1:0][31:0] addr_q;
  logic [PACKET_UNITS-1:0] nops_q;
  logic [PACKET_UNITS-1:0][2:0] units_q;
  logic [PACKET_UNITS-1:0] in_packet_q;
  logic conflict_free_q;
  packet_t dc_pkt_q;
  logic packet_matches;
  logic dc_empty;

  function automatic logic [PACKET_UNITS-1:0] low_mask(input int unsigned count);
    return PACKET_UNITS'((1 << count) - 1);
  endfunction

  // Read the p-bit, unit slot and NOP opcode from each word
  always_comb begin
    for (int i = 0; i < PACKET_UNITS; i++) begin
      pbits[i] = instr[i][0];
      units[i] = {instr[i][F_SIDE], instr[i][F_UNIT_LO+:2]};
      nops[i]  = instr[i][F_UNIT_LO+:2] == UNIT_L && instr[i][F_OP_LO+:8] == OP_NOP;
    end
  end

  // Find where the packet ends
  always_comb begin
    for (int i = 0; i < PACKET_UNITS; i++) begin
      closes[i] = (valids | ~low_mask(i + 1)) == '1 && (pbits | ~low_mask(i)) == '1 && !pbits[i];
    end
  end

  assign nine_chained = &valids && &pbits;
  assign whole = |closes || nine_chained;

  always_comb begin
    in_packet = nine_chained ? '1 : '0;
    for (int i = 0; i < PACKET_UNITS; i++) begin
      if (closes[i]) begin
        in_packet = low_mask(i + 1);
      end
    end
  end

  // Mark packets whose instructions each have a unit of their own
  always_comb begin
    conflict_free = 1'b1;
    for (int i = 0; i < PACKET_UNITS; i++) begin
      for (int j = 0; j < i; j++) begin
        if (in_packet[i] && in_packet[j] && !nops[i] && !nops[j] && units[i] == units[j]) begin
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
    instr_q <= instr;
    addr_q <= addr;
    nops_q <= nops;
    units_q <= units;
    in_packet_q <= in_packet;
    conflict_free_q <= conflict_free;
    dc_pkt_q <= dc_pkt;
  end

  // Compare the DC packet with the slots taken
  always_comb begin
    logic found;
    packet_matches = dc_pkt.valid && dc_pkt.addr == addr_q[0];
    for (int i = 0; i < PACKET_UNITS; i++) begin
      if (in_packet_q[i] && !nops_q[i] && conflict_free_q) begin
        if (!(dc_pkt.uop[units_q[i]].valid && dc_pkt.uop[units_q[i]].instr == instr_q[i])) begin
          packet_matches = 1'b0;
        end
        if (units_q[i][1:0] == UNIT_S && dc_pkt.branch_target[units_q[i][2]] !=
            addr_q[i] + {{10{instr_q[i][27]}}, instr_q[i][27:7], 1'b0}) begin
          packet_matches = 1'b0;
        end
      end
    end
    for (int u = 0; u < PACKET_UNITS; u++) begin
      found = 1'b0;
      for (int i = 0; i < PACKET_UNITS; i++) begin
        if (in_packet_q[i] && !nops_q[i] && units_q[i] == 3'(u) &&
            dc_pkt.uop[u].instr == instr_q[i]) begin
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
  assert property (@(posedge clk) !rst_n || !take || whole);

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
  assert property (@(posedge clk) disable iff (!rst_n) take |-> whole);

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
