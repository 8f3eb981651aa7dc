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

  localparam int unsigned WINDOW = PACKET_UNITS;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned INDEX_W = 5;
  localparam int unsigned COUNT_BITS = 4;
  localparam int unsigned NOP_BITS = 3;
  localparam logic [2:0] DC_BRANCH_LEFT = 3'd5;

  localparam int unsigned STREAMS = 2;
  localparam int unsigned POSITIONS = 2;
  localparam int unsigned SECOND_SLOTS = PACKET_UNITS;

  // Both streams' windows, read side by side
  slot_t [STREAMS-1:0][WINDOW-1:0] stream_window;
  logic [STREAMS-1:0][WINDOW-1:0] stream_present;
  logic [STREAMS-1:0][WINDOW-1:0][31:5] stream_packet;
  logic [STREAMS-1:0][SLOT_W-1:0] stream_count;
  logic [STREAMS-1:0][SLOT_W-1:0] stream_second_count;
  logic [STREAMS-1:0] stream_second_valid;
  logic [STREAMS-1:0][WINDOW-1:0] stream_last;
  logic [STREAMS-1:0] stream_beyond;
  logic [STREAMS-1:0] stream_available;

  logic sid;
  logic [SLOT_W-1:0] ptr;
  logic [SLOT_W-1:0] first_count;
  // The second packet's size is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic [SLOT_W-1:0] second_count;
  logic second_valid;
  // verilator lint_on UNUSEDSIGNAL

  slot_t [WINDOW-1:0] window;
  logic [WINDOW-1:0][31:0] window_word;
  logic [WINDOW-1:0] present;
  // Slot addresses past the first are read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic [WINDOW-1:0][31:0] slot_addr;
  // verilator lint_on UNUSEDSIGNAL
  route_t [WINDOW-1:0] route;
  logic [WINDOW-1:0] last;
  logic beyond_first;

  logic [WINDOW-1:0] member;
  // The window's own packet end is read by the bound checker against the flop-based one
  // verilator lint_off UNUSEDSIGNAL
  logic [WINDOW-1:0] closes;
  // verilator lint_on UNUSEDSIGNAL
  logic [WINDOW-1:0] is_instr;
  logic [WINDOW-1:0] is_nop;
  logic [WINDOW-1:0] reads_cross;
  logic [WINDOW-1:0][2:0] unit_slot;
  logic [SIDES-1:0][31:0] side_target;
  logic chained_nine;
  logic available;
  logic [COUNT_BITS-1:0] size;
  logic [INDEX_W-1:0] end_index;
  logic retire;
  logic undef_found;
  logic unit_conflict;
  logic cross_conflict;
  logic branch_found;
  logic branch_side;
  packet_t packet;

  logic continuing;
  logic build_new;
  logic [NOP_BITS-1:0] nop_left_q;
  logic [NOP_BITS-1:0] nop_rest;
  logic dc_branch_valid_q;
  logic dc_branch_side_q;

  // Read each stream's window at its slot pointer
  // Each window position takes one of the 28 slots through a select decoded from flops alone,
  // and the stream is chosen last, because the due target arrives late with a wide fan-out.
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic first_pos;
      logic first_valid;
      first_pos = fe.first_pos[s];
      first_valid = fe.xpkt[s][first_pos].valid;
      stream_count[s] = fe.xpkt[s][first_pos].count;
      stream_second_count[s] = fe.xpkt[s][!first_pos].count;
      stream_second_valid[s] = fe.xpkt[s][!first_pos].valid;
      stream_beyond[s] = fe.slot_ptr[s] >= stream_count[s];

      // Find a whole packet from the flops alone, since the stall tree waits for it: two
      // expanded packets always hold one, and one packet does when eight slots remain or a
      // p-bit from the pointer on is clear
      stream_available[s] = first_valid && (stream_second_valid[s] ||
          5'(stream_count[s]) >= 5'(fe.slot_ptr[s]) + 5'(PACKET_UNITS));
      for (int j = 0; j < MAX_SLOTS; j++) begin
        if (first_valid && SLOT_W'(j) >= fe.slot_ptr[s] && SLOT_W'(j) < stream_count[s] &&
            !fe.xpkt[s][first_pos].slot[j].instr[0]) begin
          stream_available[s] = 1'b1;
        end
      end
      for (int k = 0; k < WINDOW; k++) begin
        logic [INDEX_W-1:0] index;
        logic [INDEX_W-1:0] beyond;
        logic in_first;
        index = INDEX_W'(fe.slot_ptr[s]) + INDEX_W'(k);
        beyond = index - INDEX_W'(stream_count[s]);
        in_first = index < INDEX_W'(stream_count[s]);
        stream_last[s][k] = index + 1'b1 == INDEX_W'(stream_count[s]);
        stream_window[s][k] = '0;
        stream_packet[s][k] = '0;
        for (int p = 0; p < POSITIONS; p++) begin
          logic is_first;
          is_first = 1'(p) == first_pos;
          for (int j = 0; j < MAX_SLOTS; j++) begin
            if (is_first ? (in_first && index == INDEX_W'(j)) :
                (!in_first && j < SECOND_SLOTS && beyond == INDEX_W'(j))) begin
              stream_window[s][k] = stream_window[s][k] | fe.xpkt[s][p].slot[j];
            end
          end
          if (is_first == in_first) stream_packet[s][k] = stream_packet[s][k] | fe.xpkt[s][p].addr;
        end
        stream_present[s][k] = first_valid && (in_first || stream_second_valid[s]);
      end
    end
  end

  // Select the stream
  assign sid = fe.cur_sid ^ dpctl.tgt_due;
  assign ptr = fe.slot_ptr[sid];
  assign first_count = stream_count[sid];
  assign second_count = stream_second_count[sid];
  assign second_valid = stream_second_valid[sid];
  assign last = stream_last[sid];
  assign beyond_first = stream_beyond[sid];

  always_comb begin
    for (int k = 0; k < WINDOW; k++) begin
      window[k] = stream_window[sid][k];
      present[k] = stream_present[sid][k];
      slot_addr[k] = {stream_packet[sid][k], window[k].offset, 1'b0};
      window_word[k] = window[k].instr;
      route[k] = route_decode(window_word[k]);
    end
  end

  // Find the packet extent
  always_comb begin
    logic chained;
    chained = 1'b1;
    for (int i = 0; i < WINDOW; i++) begin
      member[i] = chained && present[i];
      chained   = member[i] && route[i].pbit;
      closes[i] = member[i] && !route[i].pbit;
    end
  end

  assign chained_nine = member[WINDOW-1] && route[WINDOW-1].pbit;
  assign available = stream_available[sid];

  always_comb begin
    size = '0;
    for (int i = 0; i < WINDOW; i++) begin
      size = size + COUNT_BITS'(member[i]);
    end
  end

  // Move the pointer past the packet, retiring the first expanded packet at its end
  // Retirement is found from the member that holds the last slot rather than from the size, so
  // that PX's refill enable does not wait for the sum.
  assign end_index = INDEX_W'(ptr) + INDEX_W'(size);
  assign retire = beyond_first || |(member & last);

  // Classify the slots
  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      is_nop[i] = member[i] && route[i].is_nop;
      is_instr[i] = member[i] && !route[i].is_nop;
      reads_cross[i] = is_instr[i] && route[i].xpath;
      unit_slot[i] = {route[i].side, route[i].unit};
    end
  end

  // Check the packet
  always_comb begin
    undef_found = 1'b0;
    unit_conflict = chained_nine;
    cross_conflict = 1'b0;
    for (int i = 0; i < WINDOW; i++) begin
      undef_found = undef_found || (member[i] && route[i].undef);
      for (int j = i + 1; j < WINDOW; j++) begin
        if (is_instr[i] && is_instr[j] && unit_slot[i] == unit_slot[j]) unit_conflict = 1'b1;
        if (is_nop[i] && is_nop[j]) unit_conflict = 1'b1;
        if (reads_cross[i] && reads_cross[j] && route[i].side == route[j].side) begin
          cross_conflict = 1'b1;
        end
      end
    end
  end

  // Route to the unit slots
  always_comb begin
    packet = '0;
    packet.valid = 1'b1;
    packet.addr = slot_addr[0];
    packet.nop_count = 4'd1;
    packet.branch_target = side_target;
    nop_rest = '0;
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
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (is_instr[i]) begin
        packet.uop[unit_slot[i]].valid = 1'b1;
        packet.uop[unit_slot[i]].instr = window_word[i];
      end
      // An undefined NOP count could read as a continuation, so it is left out
      if (is_nop[i] && !route[i].undef) begin
        packet.nop_count = route[i].nop_count;
        nop_rest = NOP_BITS'(route[i].nop_count - 4'd1);
      end
    end
  end

  // Add the displacement of each side's first .S slot
  // Members are a prefix of the window, so the first .S slot of a side from the pointer on is
  // the packet's own .S instruction whenever the packet has one. It is found in the expanded
  // packets directly, which keeps the window read and the p-bit chain off the adder's inputs.
  always_comb begin
    logic [STREAMS-1:0][SIDES-1:0][31:0] base;
    logic [STREAMS-1:0][SIDES-1:0][21:0] disp;
    for (int s = 0; s < STREAMS; s++) begin
      for (int side = 0; side < SIDES; side++) begin
        logic found;
        logic first_pos;
        first_pos = fe.first_pos[s];
        base[s][side] = '0;
        disp[s][side] = '0;
        found = 1'b0;
        for (int j = 0; j < MAX_SLOTS; j++) begin
          slot_t slot;
          slot = fe.xpkt[s][first_pos].slot[j];
          if (!found && SLOT_W'(j) >= fe.slot_ptr[s] && SLOT_W'(j) < stream_count[s] &&
              slot.instr[F_UNIT_LO+:2] == UNIT_S && slot.instr[F_SIDE] == 1'(side)) begin
            base[s][side] = {fe.xpkt[s][first_pos].addr, slot.offset, 1'b0};
            disp[s][side] = {slot.instr[27:7], 1'b0};
            found = 1'b1;
          end
        end
        for (int j = 0; j < SECOND_SLOTS; j++) begin
          slot_t slot;
          slot = fe.xpkt[s][!first_pos].slot[j];
          if (!found && slot.instr[F_UNIT_LO+:2] == UNIT_S && slot.instr[F_SIDE] == 1'(side)) begin
            base[s][side] = {fe.xpkt[s][!first_pos].addr, slot.offset, 1'b0};
            disp[s][side] = {slot.instr[27:7], 1'b0};
            found = 1'b1;
          end
        end
      end
    end
    for (int side = 0; side < SIDES; side++) begin
      side_target[side] = add_displacement(base[sid][side], disp[sid][side]);
    end
  end

  // Find the first PC-relative branch
  always_comb begin
    branch_found = 1'b0;
    branch_side  = 1'b0;
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (is_instr[i] && route[i].disp_branch) begin
        branch_found = 1'b1;
        branch_side  = route[i].side;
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
  assign fe.take_retire = retire;
  assign fe.take_ptr = retire ? SLOT_W'(end_index - INDEX_W'(first_count)) : SLOT_W'(end_index);
  assign fe.starved_cur = build_new && !available && !dpctl.tgt_due;
  assign fe.take_ready = build_new && !issue.stall;
  assign fe.redirect = dpctl.redirect;
  assign fe.redirect_addr = dpctl.redirect_addr;

  // Request the oldest pending target, a branch in DC when the queue has none
  always_comb begin
    fe.tgt_req_valid = 1'b0;
    fe.tgt_req_addr  = issue.dc_pkt.branch_target[dc_branch_side_q];
    fe.tgt_req_left  = DC_BRANCH_LEFT;
    if (dpctl.req_valid) begin
      fe.tgt_req_valid = 1'b1;
      fe.tgt_req_addr  = dpctl.req_addr;
      fe.tgt_req_left  = dpctl.req_left;
    end else if (dc_branch_valid_q) begin
      fe.tgt_req_valid = 1'b1;
    end
  end

  // Register the packet into DC
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue.dc_pkt <= '0;
      dc_branch_valid_q <= 1'b0;
      dc_branch_side_q <= 1'b0;
      nop_left_q <= '0;
    end else if (!issue.stall) begin
      if (dpctl.flush || dpctl.hold) begin
        issue.dc_pkt <= '0;
        dc_branch_valid_q <= 1'b0;
        nop_left_q <= '0;
      end else if (continuing) begin
        issue.dc_pkt <= '0;
        issue.dc_pkt.valid <= 1'b1;
        issue.dc_pkt.addr <= issue.dc_pkt.addr;
        dc_branch_valid_q <= 1'b0;
        nop_left_q <= nop_left_q - 1'b1;
      end else if (available) begin
        issue.dc_pkt <= packet;
        dc_branch_valid_q <= branch_found;
        dc_branch_side_q <= branch_side;
        nop_left_q <= nop_rest;
      end else begin
        // Starved in a drain cycle, which is an empty issue cycle
        issue.dc_pkt <= '0;
        dc_branch_valid_q <= 1'b0;
        nop_left_q <= '0;
      end
    end
  end

endmodule
