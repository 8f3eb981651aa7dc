// Packet expansion

module fdsp_expand
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    fdsp_fbuf_if.px fbuf,
    fdsp_fe_if.fe   fe
);

  localparam int unsigned STREAMS = 2;
  localparam int unsigned POSITIONS = 2;
  localparam int unsigned BODY_WORDS = FETCH_WORDS - 1;
  localparam int unsigned SLOT_W = 4;

  // Expanded packets by stream id and position
  logic [POSITIONS-1:0] pos_valid[STREAMS];
  xpkt_t pos_pkt[STREAMS][POSITIONS];
  logic first_q[STREAMS];
  logic [SLOT_W-1:0] ptr_q[STREAMS];

  // First packet of a stream, whose slots below the start address are skipped
  logic start_q[STREAMS];
  logic [4:1] start_off_q[STREAMS];

  // Target request as last seen
  logic tgt_active_q;
  logic [31:0] tgt_addr_q;
  logic starved_q;

  logic cur_sid;
  logic tgt_sid;
  logic take_sid;
  logic redirect;
  logic switch_tgt;
  logic tgt_start;
  logic tgt_stop;
  logic [STREAMS-1:0] drop;

  xpkt_t x_pkt[STREAMS];
  logic [SLOT_W-1:0] x_skip[STREAMS];
  logic pop[STREAMS];
  logic write_first[STREAMS];
  logic write_pos[STREAMS];
  logic both_valid[STREAMS];
  logic retire_ahead[STREAMS];

  assign cur_sid = fbuf.cur_sid;
  assign tgt_sid = ~cur_sid;
  assign take_sid = cur_sid ^ fe.take_tgt;

  // Decode stream commands
  always_comb begin
    logic tgt_new;
    redirect = fe.redirect;
    switch_tgt = fe.take && fe.take_tgt && !redirect;
    tgt_new = fe.tgt_req_valid && (!tgt_active_q || fe.tgt_req_addr != tgt_addr_q);
    // A switch needs a target with packets and a request that stays, so neither command can
    // come with it, and the late switch is kept out of both.
    tgt_start = !redirect && tgt_new;
    tgt_stop = !redirect && tgt_active_q && !fe.tgt_req_valid;

    drop = '0;
    if (redirect) drop = '1;
    else if (switch_tgt) drop[cur_sid] = 1'b1;
    else if (tgt_start || tgt_stop) drop[tgt_sid] = 1'b1;
  end

  assign fbuf.redirect = redirect;
  assign fbuf.redirect_addr = fe.redirect_addr[31:1];
  assign fbuf.switch_tgt = switch_tgt;
  assign fbuf.tgt_start = tgt_start;
  assign fbuf.tgt_addr = fe.tgt_req_addr[31:1];
  assign fbuf.tgt_stop = tgt_stop;
  assign fbuf.tgt_left = fe.tgt_req_left;
  assign fbuf.cur_starved = starved_q;

  // Halfword addresses leave bit 0 unused
  logic unused_addr_bits;
  assign unused_addr_bits = fe.redirect_addr[0] ^ fe.tgt_req_addr[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tgt_active_q <= 1'b0;
      starved_q <= 1'b0;
    end else begin
      tgt_active_q <= !redirect && !switch_tgt && fe.tgt_req_valid;
      starved_q <= fe.starved_cur && !redirect && !switch_tgt;
    end
  end

  always_ff @(posedge clk) begin
    if (tgt_start) tgt_addr_q <= fe.tgt_req_addr;
  end

  // Expand the oldest buffered packet of each stream
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    header_t hdr;
    logic is_hdr;
    logic no_compact;
    logic [FETCH_WORDS-1:0] compact;
    logic [SLOT_W-1:0] first_slot[FETCH_WORDS];
    logic [31:0] low[FETCH_WORDS];
    logic [31:0] high[FETCH_WORDS];

    assign hdr = header_t'(fbuf.head_data[s][FETCH_BITS-1-:XLEN]);
    assign is_hdr = hdr.sig == HEADER_SIG;
    assign no_compact = is_hdr && hdr.layout == '0;

    // Split the words into slots
    always_comb begin
      logic [SLOT_W-1:0] next;
      next = '0;
      for (int w = 0; w < FETCH_WORDS; w++) begin
        logic [XLEN-1:0] word;
        word = fbuf.head_data[s][w*XLEN+:XLEN];
        compact[w] = is_hdr && !no_compact && w < BODY_WORDS && hdr.layout[w%BODY_WORDS];
        first_slot[w] = next;
        next = next + (compact[w] ? SLOT_W'(2) : SLOT_W'(1));
        if (compact[w]) begin
          low[w]  = expand_compact(word[15:0], hdr) | {31'd0, hdr.pbits[(2*w)%MAX_SLOTS]};
          high[w] = expand_compact(word[31:16], hdr) | {31'd0, hdr.pbits[(2*w+1)%MAX_SLOTS]};
        end else begin
          low[w]  = no_compact ? UNDEF_SLOT : word;
          high[w] = '0;
        end
      end
    end

    // Pack the slots densely in address order
    always_comb begin
      logic [SLOT_W-1:0] count;
      logic [SLOT_W-1:0] skip;
      x_pkt[s] = '0;
      x_pkt[s].valid = 1'b1;
      x_pkt[s].addr = fbuf.head_addr[s];
      count = '0;
      skip = '0;
      for (int w = 0; w < FETCH_WORDS; w++) begin
        // A header word gives no slot unless its layout marks no compact word
        if (w < BODY_WORDS || !is_hdr || no_compact) begin
          for (int j = 0; j < MAX_SLOTS; j++) begin
            if (first_slot[w] == SLOT_W'(j)) begin
              x_pkt[s].slot[j].instr = x_pkt[s].slot[j].instr | low[w];
              x_pkt[s].slot[j].offset = x_pkt[s].slot[j].offset | {3'(w), 1'b0};
            end
            if (compact[w] && first_slot[w] + 1'b1 == SLOT_W'(j)) begin
              x_pkt[s].slot[j].instr = x_pkt[s].slot[j].instr | high[w];
              x_pkt[s].slot[j].offset = x_pkt[s].slot[j].offset | {3'(w), 1'b1};
            end
          end
          count = count + (compact[w] ? SLOT_W'(2) : SLOT_W'(1));

          // A start inside a 32-bit word selects that word
          if ({3'(w), 1'b1} < start_off_q[s]) skip = skip + 1'b1;
          if (compact[w] && {3'(w), 1'b0} < start_off_q[s]) skip = skip + 1'b1;
        end
      end
      x_pkt[s].count = count;
      x_skip[s] = skip;
    end

    // Find whether DP's next packet of this stream retires the first expanded packet
    // It does when the packet reaches the first packet's last slot, which its p-bits from the
    // pointer on tell without DP's window. The refill enable then waits for no window logic.
    always_comb begin
      logic [SLOT_W-1:0] count;
      logic [SLOT_W:0] remaining;
      logic chained;
      count = pos_pkt[s][first_q[s]].count;
      remaining = {1'b0, count} - {1'b0, ptr_q[s]};
      chained = 1'b1;
      for (int j = 0; j < MAX_SLOTS; j++) begin
        if (SLOT_W'(j) >= ptr_q[s] && SLOT_W'(j) + 1'b1 < count &&
            !pos_pkt[s][first_q[s]].slot[j].instr[0]) begin
          chained = 1'b0;
        end
      end
      retire_ahead[s] = remaining <= (SLOT_W + 1)'(PACKET_UNITS) && chained;
    end

    // Choose the position to fill, which never depends on the packet DP takes now
    always_comb begin
      both_valid[s] = pos_valid[s][0] && pos_valid[s][1];
      write_first[s] = !pos_valid[s][first_q[s]];
      write_pos[s] = (pos_valid[s][first_q[s]] && !both_valid[s]) ? !first_q[s] : first_q[s];
      pop[s] = fbuf.head_valid[s] &&
          (!both_valid[s] || (fe.take_ready && take_sid == 1'(s) && retire_ahead[s]));
    end

    // Update positions and the slot pointer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pos_valid[s] <= '0;
        first_q[s] <= 1'b0;
        ptr_q[s] <= '0;
        start_q[s] <= s == 0;
        start_off_q[s] <= '0;
      end else if (drop[s]) begin
        pos_valid[s] <= '0;
        first_q[s] <= 1'b0;
        ptr_q[s] <= '0;
        start_q[s] <= (redirect && cur_sid == 1'(s)) || (tgt_start && tgt_sid == 1'(s));
        start_off_q[s] <= redirect ? fe.redirect_addr[4:1] : fe.tgt_req_addr[4:1];
      end else begin
        if (fe.take && take_sid == 1'(s)) begin
          ptr_q[s] <= fe.take_ptr;
          if (fe.take_retire) begin
            pos_valid[s][first_q[s]] <= 1'b0;
            first_q[s] <= !first_q[s];
          end
        end
        if (pop[s]) begin
          pos_valid[s][write_pos[s]] <= 1'b1;
          if (write_first[s] && start_q[s]) begin
            ptr_q[s]   <= x_skip[s];
            start_q[s] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (pop[s]) pos_pkt[s][write_pos[s]] <= x_pkt[s];
    end
  end

  // Present the positions
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      for (int p = 0; p < POSITIONS; p++) begin
        fe.xpkt[s][p] = pos_pkt[s][p];
        fe.xpkt[s][p].valid = pos_valid[s][p];
      end
      fe.first_pos[s] = first_q[s];
      fe.slot_ptr[s] = ptr_q[s];
      fbuf.taken[s] = fe.take && take_sid == 1'(s);
      fbuf.pop[s] = pop[s];
    end
  end

  assign fe.cur_sid = cur_sid;

endmodule
