// Front-end program order checker

module fdsp_fe_order_checker
  import fdsp_pkg::*;
#(
    parameter bit CHECK_UNITS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [31:9] boot_addr,
    input logic stall,
    input logic flush,
    input logic redirect,
    input logic [31:0] redirect_addr,
    input logic tgt_due,
    input logic [31:0] tgt_addr,
    input logic take,
    input packet_t dc_pkt,

    // Program memory at the packet the next execute packet starts in, and the one after
    output logic [31:5] look_addr,
    input logic [1:0][FETCH_BITS-1:0] look_data,
    input logic [1:0] look_known
);

  localparam int unsigned LIST = MAX_SLOTS;
  localparam int unsigned WINDOW = PACKET_UNITS;

  // Next slot in program order, as a packet and a halfword offset
  logic [31:5] pos_pa;
  logic [4:0] pos_half;

  logic [31:5] start_pa;
  logic [4:0] start_half;

  // Slots of the two packets in address order
  logic [1:0][4:0] list_count;
  logic [1:0][LIST-1:0][3:0] list_offset;
  logic [1:0][LIST-1:0][31:0] list_instr;
  logic [1:0][LIST-1:0] list_compact;
  logic [1:0][LIST-1:0] list_undef;
  logic [1:0][7:0] word_single;

  // Expected execute packet
  logic [4:0] first_index;
  logic [WINDOW-1:0] ref_second;
  logic [WINDOW-1:0][3:0] ref_offset;
  logic [WINDOW-1:0][31:0] ref_instr;
  logic [WINDOW-1:0] ref_compact;
  logic [WINDOW-1:0] ref_undef;
  logic [WINDOW-1:0][31:0] ref_addr;
  logic [WINDOW-1:0] ref_member;
  logic [WINDOW-1:0] ref_nop;
  logic [WINDOW-1:0][2:0] ref_unit;
  logic [3:0] ref_size;
  logic ref_conflict_free;
  logic ref_has_undef;
  logic ref_uses_second;
  logic [31:5] next_pa;
  logic [4:0] next_half;

  // Packet taken last cycle and the DC register before it
  logic issued_q;
  logic idle_q;
  logic stalled_q;
  logic [31:0] exp_addr_q;
  logic [WINDOW-1:0] exp_member_q;
  logic [WINDOW-1:0] exp_nop_q;
  logic [WINDOW-1:0][2:0] exp_unit_q;
  logic [WINDOW-1:0][31:0] exp_instr_q;
  logic exp_conflict_free_q;
  logic exp_has_undef_q;
  logic [PACKET_UNITS-1:0][32:0] dc_uops;
  logic [PACKET_UNITS-1:0][32:0] dc_uops_q;
  logic dc_valid_q;
  logic [31:0] dc_addr_q;

  logic packet_matches;
  logic dc_has_uop;
  logic dc_idle_ok;
  logic dc_held;
  logic window_fetched;

  // Choose where the packet starts
  always_comb begin
    if (tgt_due) begin
      start_pa   = tgt_addr[31:5];
      start_half = {1'b0, tgt_addr[4:1]};
    end else begin
      start_pa   = pos_pa;
      start_half = pos_half;
    end
  end

  assign look_addr = start_pa;

  // List the slots of both packets
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [31:0] hdr_word;
      logic header;
      logic blank_layout;
      logic [4:0] n;
      hdr_word = look_data[p][7*32+:32];
      header = hdr_word[31:28] == HEADER_SIG;
      blank_layout = header && hdr_word[27:21] == '0;
      n = '0;
      list_offset[p] = '0;
      list_instr[p] = '0;
      list_compact[p] = '0;
      list_undef[p] = '0;
      word_single[p] = '1;
      for (int w = 0; w < 8; w++) begin
        logic [31:0] word;
        logic paired;
        word = look_data[p][w*32+:32];
        paired = header && !blank_layout && w < 7 && hdr_word[21+w];
        if (paired) begin
          word_single[p][w] = 1'b0;
          list_offset[p][n[3:0]] = 4'(2 * w);
          list_instr[p][n[3:0]] = {expand_compact(word[15:0], header_t'(hdr_word))[31:1],
                                   hdr_word[7+2*w]};
          list_compact[p][n[3:0]] = 1'b1;
          n = n + 1'b1;
          list_offset[p][n[3:0]] = 4'(2 * w + 1);
          list_instr[p][n[3:0]] = {expand_compact(word[31:16], header_t'(hdr_word))[31:1],
                                   hdr_word[8+2*w]};
          list_compact[p][n[3:0]] = 1'b1;
          n = n + 1'b1;
        end else if (!header || blank_layout || w < 7) begin
          list_offset[p][n[3:0]] = 4'(2 * w);
          list_instr[p][n[3:0]] = blank_layout ? 32'd1 : word;
          list_undef[p][n[3:0]] = blank_layout;
          n = n + 1'b1;
        end
      end
      list_count[p] = n;
    end
  end

  // Skip the slots below the start; a start inside a 32-bit word selects that word
  always_comb begin
    logic [4:0] from;
    from = start_half;
    if (start_half[0] && !start_half[4] && word_single[0][start_half[3:1]]) begin
      from = start_half - 1'b1;
    end
    first_index = '0;
    for (int j = 0; j < LIST; j++) begin
      if (5'(j) < list_count[0] && {1'b0, list_offset[0][j]} < from) first_index = first_index + 1'b1;
    end
  end

  // Read eight slots from the start, across into the next packet
  always_comb begin
    for (int k = 0; k < WINDOW; k++) begin
      logic [4:0] index;
      logic [4:0] beyond;
      index = first_index + 5'(k);
      beyond = index - list_count[0];
      ref_second[k] = index >= list_count[0];
      if (ref_second[k]) begin
        ref_offset[k]  = list_offset[1][beyond[3:0]];
        ref_instr[k]   = list_instr[1][beyond[3:0]];
        ref_compact[k] = list_compact[1][beyond[3:0]];
        ref_undef[k]   = list_undef[1][beyond[3:0]];
        ref_addr[k]    = {start_pa + 1'b1, ref_offset[k], 1'b0};
      end else begin
        ref_offset[k]  = list_offset[0][index[3:0]];
        ref_instr[k]   = list_instr[0][index[3:0]];
        ref_compact[k] = list_compact[0][index[3:0]];
        ref_undef[k]   = list_undef[0][index[3:0]];
        ref_addr[k]    = {start_pa, ref_offset[k], 1'b0};
      end
    end
  end

  // Chain the slots by their p-bits
  always_comb begin
    logic chained;
    chained = 1'b1;
    ref_size = '0;
    ref_has_undef = 1'b0;
    ref_uses_second = 1'b0;
    for (int k = 0; k < WINDOW; k++) begin
      ref_member[k] = chained;
      chained = chained && ref_instr[k][0];
      ref_nop[k] = ref_instr[k][3:2] == UNIT_L && ref_instr[k][11:4] == OP_NOP;
      ref_unit[k] = {ref_instr[k][1], ref_instr[k][3:2]};
      if (ref_member[k]) begin
        ref_size = ref_size + 1'b1;
        if (ref_undef[k]) ref_has_undef = 1'b1;
        if (ref_second[k]) ref_uses_second = 1'b1;
      end
    end
  end

  always_comb begin
    ref_conflict_free = 1'b1;
    for (int i = 0; i < WINDOW; i++) begin
      for (int j = 0; j < i; j++) begin
        if (ref_member[i] && ref_member[j] && !ref_nop[i] && !ref_nop[j] &&
            ref_unit[i] == ref_unit[j]) begin
          ref_conflict_free = 1'b0;
        end
      end
    end
  end

  // Step past the last slot of the packet
  always_comb begin
    next_pa = start_pa;
    next_half = '0;
    for (int k = 0; k < WINDOW; k++) begin
      if (4'(k + 1) == ref_size) begin
        next_pa = ref_second[k] ? start_pa + 1'b1 : start_pa;
        next_half = {1'b0, ref_offset[k]} + (ref_compact[k] ? 5'd1 : 5'd2);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos_pa   <= {boot_addr, 4'd0};
      pos_half <= '0;
    end else if (redirect) begin
      pos_pa   <= redirect_addr[31:5];
      pos_half <= {1'b0, redirect_addr[4:1]};
    end else if (take && !stall) begin
      pos_pa   <= next_pa;
      pos_half <= next_half;
    end
  end

  // Remember the packet taken and what DC held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q  <= 1'b0;
      idle_q    <= 1'b0;
      stalled_q <= 1'b0;
    end else begin
      issued_q  <= take && !stall && !flush;
      idle_q    <= !stall && !(take && !flush);
      stalled_q <= stall;
    end
  end

  always_ff @(posedge clk) begin
    exp_addr_q <= ref_addr[0];
    exp_member_q <= ref_member;
    exp_nop_q <= ref_nop;
    exp_unit_q <= ref_unit;
    exp_instr_q <= ref_instr;
    exp_conflict_free_q <= ref_conflict_free;
    exp_has_undef_q <= ref_has_undef;
    dc_uops_q <= dc_uops;
    dc_valid_q <= dc_pkt.valid;
    dc_addr_q <= dc_pkt.addr;
  end

  // Compare DC with the expected packet
  always_comb begin
    packet_matches = dc_pkt.valid && dc_pkt.addr == exp_addr_q;
    if (CHECK_UNITS && exp_conflict_free_q && !exp_has_undef_q) begin
      for (int u = 0; u < PACKET_UNITS; u++) begin
        logic wanted;
        logic found;
        wanted = 1'b0;
        found  = 1'b0;
        for (int k = 0; k < WINDOW; k++) begin
          if (exp_member_q[k] && !exp_nop_q[k] && exp_unit_q[k] == 3'(u)) begin
            wanted = 1'b1;
            found = dc_pkt.uop[u].instr == exp_instr_q[k];
          end
        end
        if (dc_pkt.uop[u].valid != wanted || (wanted && !found)) packet_matches = 1'b0;
      end
    end
  end

  // Keep what DC holds of each slot
  always_comb begin
    dc_has_uop = 1'b0;
    for (int u = 0; u < PACKET_UNITS; u++) begin
      dc_uops[u] = {dc_pkt.uop[u].valid, dc_pkt.uop[u].instr};
      if (!CHECK_UNITS) dc_uops[u][31:0] = '0;
      if (dc_pkt.uop[u].valid) dc_has_uop = 1'b1;
    end
  end

  assign dc_held = dc_pkt.valid == dc_valid_q && dc_pkt.addr == dc_addr_q && dc_uops == dc_uops_q;

  // An issue cycle without a take leaves DC empty or continues the NOP packet in it
  assign dc_idle_ok = !dc_has_uop &&
      (!dc_pkt.valid || (dc_valid_q && dc_pkt.addr == dc_addr_q));

  assign window_fetched = look_known[0] && (look_known[1] || !ref_uses_second);

`ifdef FORMAL
  takes_in_issue_cycle :
  assert property (@(posedge clk) !rst_n || !take || !stall);

  issues_next_in_order :
  assert property (@(posedge clk) !rst_n || !issued_q || packet_matches);

  issues_nothing_untaken :
  assert property (@(posedge clk) !rst_n || !idle_q || dc_idle_ok);

  holds_dc_in_stall :
  assert property (@(posedge clk) !rst_n || !stalled_q || dc_held);
`else
  takes_in_issue_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !stall);

  // The simulator alone learns the program from the port
  takes_fetched_slots :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> window_fetched);

  issues_next_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q |-> packet_matches);

  issues_nothing_untaken :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q |-> dc_idle_ok);

  holds_dc_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stalled_q |-> dc_held);
`endif

endmodule
