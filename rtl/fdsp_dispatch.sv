// Execute packet dispatch

module fdsp_dispatch
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    fdsp_fe_if.dp fe,
    fdsp_issue_if.dp issue,
    fdsp_dpctl_if.dp dpctl
);

  localparam int unsigned COUNT_BITS = 4;
  localparam int unsigned NOP_BITS = 3;

  slot_t [PACKET_UNITS-1:0] window;
  logic [PACKET_UNITS-1:0] member;
  logic [PACKET_UNITS-1:0] closes;
  logic [PACKET_UNITS-1:0] is_instr;
  logic [PACKET_UNITS-1:0] is_nop;
  logic [PACKET_UNITS-1:0] reads_cross;
  logic [PACKET_UNITS-1:0][2:0] unit_slot;
  logic [PACKET_UNITS-1:0][31:0] slot_target;
  logic complete;
  logic chained_nine;
  logic available;
  logic [COUNT_BITS-1:0] size;
  logic undef_found;
  logic unit_conflict;
  logic cross_conflict;
  logic branch_found;
  logic [31:0] branch_target;
  packet_t packet;

  logic continuing;
  logic build_new;
  logic [NOP_BITS-1:0] nop_left_q;
  logic [31:0] nop_addr_q;
  logic dc_branch_valid_q;
  logic [31:0] dc_branch_target_q;

  // Select the stream
  assign window = dpctl.tgt_due ? fe.tgt_slot : fe.cur_slot;

  // Find the packet extent
  always_comb begin
    logic chained;
    chained = 1'b1;
    for (int i = 0; i < PACKET_UNITS; i++) begin
      member[i] = chained && window[i].valid;
      chained   = member[i] && window[i].pbit;
    end
    for (int i = 0; i < PACKET_UNITS; i++) begin
      closes[i] = member[i] && !window[i].pbit;
    end
  end

  assign complete = |closes;
  assign chained_nine = member[PACKET_UNITS-1] && window[PACKET_UNITS-1].pbit;
  assign available = complete || chained_nine;

  always_comb begin
    size = '0;
    for (int i = 0; i < PACKET_UNITS; i++) begin
      size = size + COUNT_BITS'(member[i]);
    end
  end

  // Classify the slots
  always_comb begin
    for (int i = 0; i < PACKET_UNITS; i++) begin
      is_nop[i] = member[i] && window[i].pd.is_nop;
      is_instr[i] = member[i] && !window[i].pd.is_nop;
      reads_cross[i] = is_instr[i] && (window[i].pd.rd2.xpath || window[i].pd.rd3.xpath);
      unit_slot[i] = {window[i].pd.side, window[i].pd.unit};
      slot_target[i] = window[i].addr + window[i].pd.disp;
    end
  end

  // Check the packet
  always_comb begin
    undef_found = 1'b0;
    unit_conflict = chained_nine;
    cross_conflict = 1'b0;
    for (int i = 0; i < PACKET_UNITS; i++) begin
      undef_found = undef_found || (member[i] && window[i].pd.undef);
      for (int j = i + 1; j < PACKET_UNITS; j++) begin
        if (is_instr[i] && is_instr[j] && unit_slot[i] == unit_slot[j]) unit_conflict = 1'b1;
        if (is_nop[i] && is_nop[j]) unit_conflict = 1'b1;
        if (reads_cross[i] && reads_cross[j] && window[i].pd.side == window[j].pd.side) begin
          cross_conflict = 1'b1;
        end
      end
    end
  end

  // Route to the unit slots
  always_comb begin
    packet = '0;
    packet.valid = 1'b1;
    packet.addr = window[0].addr;
    packet.nop_count = 4'd1;
    if (undef_found) begin
      packet.cause = CAUSE_UNDEF;
    end else if (unit_conflict) begin
      packet.cause = CAUSE_UNIT;
    end else if (cross_conflict) begin
      packet.cause = CAUSE_XPATH;
    end else begin
      packet.cause = CAUSE_NONE;
    end

    // The lowest slot wins a unit only in packets that are annulled anyway
    for (int i = PACKET_UNITS - 1; i >= 0; i--) begin
      if (is_instr[i]) begin
        packet.uop[unit_slot[i]].valid = 1'b1;
        packet.uop[unit_slot[i]].instr = window[i].instr;
      end
      if (is_instr[i] && window[i].pd.unit == UNIT_S) begin
        packet.branch_target[window[i].pd.side] = slot_target[i];
      end
      if (is_nop[i]) packet.nop_count = window[i].pd.nop_count;
    end
  end

  // Find the first PC-relative branch
  always_comb begin
    branch_found  = 1'b0;
    branch_target = '0;
    for (int i = PACKET_UNITS - 1; i >= 0; i--) begin
      if (is_instr[i] && window[i].pd.branch == BRK_DISP) begin
        branch_found  = 1'b1;
        branch_target = slot_target[i];
      end
    end
  end

  // Choose the work of this cycle
  assign continuing = (nop_left_q != '0) && !dpctl.tgt_due;
  assign build_new = !dpctl.hold && !continuing;

  assign dpctl.starved = build_new && !available;
  assign dpctl.built = build_new && available;

  // Consume slots
  assign fe.take = build_new && available && !issue.stall;
  assign fe.take_tgt = dpctl.tgt_due;
  assign fe.take_count = size;
  assign fe.redirect = dpctl.redirect;
  assign fe.redirect_addr = dpctl.redirect_addr;

  // Request the oldest pending target
  always_comb begin
    if (dpctl.req_valid) begin
      fe.tgt_req_valid = 1'b1;
      fe.tgt_req_addr  = dpctl.req_addr;
    end else if (dc_branch_valid_q) begin
      fe.tgt_req_valid = 1'b1;
      fe.tgt_req_addr  = dc_branch_target_q;
    end else begin
      fe.tgt_req_valid = build_new && branch_found;
      fe.tgt_req_addr  = branch_target;
    end
  end

  // Register the packet into DC
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue.dc_pkt <= '0;
      dc_branch_valid_q <= 1'b0;
      dc_branch_target_q <= '0;
      nop_left_q <= '0;
      nop_addr_q <= '0;
    end else if (!issue.stall) begin
      if (dpctl.flush || dpctl.hold) begin
        issue.dc_pkt <= '0;
        dc_branch_valid_q <= 1'b0;
        nop_left_q <= '0;
      end else if (continuing) begin
        issue.dc_pkt <= '0;
        issue.dc_pkt.valid <= 1'b1;
        issue.dc_pkt.addr <= nop_addr_q;
        dc_branch_valid_q <= 1'b0;
        nop_left_q <= nop_left_q - 1'b1;
      end else if (available) begin
        issue.dc_pkt <= packet;
        dc_branch_valid_q <= branch_found;
        dc_branch_target_q <= branch_target;
        nop_left_q <= NOP_BITS'(packet.nop_count - 4'd1);
        nop_addr_q <= packet.addr;
      end else begin
        // Starved in a drain cycle, which is an empty issue cycle
        issue.dc_pkt <= '0;
        dc_branch_valid_q <= 1'b0;
        nop_left_q <= '0;
      end
    end
  end

endmodule
