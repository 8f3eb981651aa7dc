// Program fetch and fetch buffer

module fdsp_fetch
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [31:9] boot_addr,

    output logic pf_req_valid,
    input logic pf_req_ready,
    output logic [31:5] pf_req_addr,
    input logic pf_rsp_valid,
    output logic pf_rsp_ready,
    input logic [FETCH_BITS-1:0] pf_rsp_data,

    fdsp_fbuf_if.fetch fbuf
);

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned IDX_W = 3;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned STREAMS = 2;
  localparam int unsigned RESERVED = 2;
  localparam int unsigned TGT_PACKETS = 5;
  localparam int unsigned AHEAD_PACKETS = 16;
  localparam int unsigned ENDS_W = 7;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned HALVES = 2 * FETCH_WORDS;
  localparam int unsigned ENDS_COUNT_W = 5;

  typedef enum logic [1:0] {
    ENT_FREE  = 2'd0,
    ENT_PEND  = 2'd1,
    ENT_VALID = 2'd2,
    ENT_DROP  = 2'd3
  } entry_state_e;

  // Buffer entries
  entry_state_e ent_state[ENTRIES];
  logic ent_sid[ENTRIES];
  logic ent_first[ENTRIES];
  logic [FETCH_BITS-1:0] ent_data[ENTRIES];

  // Streams by id
  logic cur_sid;
  logic [STREAMS-1:0] strm_active;
  logic [31:5] strm_next[STREAMS];
  logic [31:5] strm_head[STREAMS];

  // Packet ends held or requested per stream, a requested fetch packet counted as one
  logic [ENDS_W-1:0] strm_ends[STREAMS];
  logic [STREAMS-1:0] strm_fresh;
  logic [OFFSET_W-1:0] strm_start[STREAMS];

  // Requests counted as one that still wait for their data
  logic [COUNT_W-1:0] strm_pend[STREAMS];

  // Fetch packets still to request for the target's first execute packet
  logic [1:0] tgt_first_left;

  // Last cycle's request, counted one cycle late to keep the choice off the count
  logic counted_q;
  logic counted_sid_q;

  // DP starved for the current stream in each of the last two cycles
  logic starved_again_q;

  // Per-stream order of entries, oldest first
  logic [IDX_W-1:0] ord_idx[STREAMS][ENTRIES];
  logic [IDX_W-1:0] ord_rd[STREAMS];
  logic [IDX_W-1:0] ord_wr[STREAMS];
  logic [COUNT_W-1:0] ord_count[STREAMS];

  // Outstanding requests in request order
  logic [IDX_W-1:0] out_idx[ENTRIES];
  logic [IDX_W-1:0] out_rd;
  logic [IDX_W-1:0] out_wr;
  logic [COUNT_W-1:0] out_count;

  // Request register (PG) and response ready
  logic pg_valid;
  logic [31:5] pg_addr;
  logic [IDX_W-1:0] pg_idx;
  logic rsp_ready_q;

  logic tgt_sid;
  logic [STREAMS-1:0] drop_sid;
  logic [IDX_W-1:0] head_idx[STREAMS];

  logic [COUNT_W-1:0] usable_count;
  logic [IDX_W-1:0] free_idx;
  logic [STREAMS-1:0] restart_sid;
  logic alloc_first;
  logic rsp_counted;
  logic [OFFSET_W-1:0] rsp_start;
  logic [HALVES-1:0] rsp_keep;
  logic [ENDS_COUNT_W-1:0] rsp_ends;
  logic [ENDS_W-1:0] ends_base[STREAMS];
  logic [ENDS_COUNT_W-1:0] rsp_add[STREAMS];
  logic [ENDS_W-1:0] ends_now[STREAMS];
  logic [STREAMS-1:0] ends_arrived;
  logic [COUNT_W-1:0] pend_now[STREAMS];
  logic signed [ENDS_W:0] cur_gap;
  logic signed [ENDS_W:0] tgt_gap;
  logic signed [ENDS_W:0] ahead_gap;
  logic cur_short;
  logic ahead_short;
  logic tgt_short;
  logic [1:0] tgt_first_need;
  logic tgt_urgent;
  logic tgt_on;
  logic tgt_due;
  logic cur_room;
  logic tgt_room;
  logic cur_want;
  logic tgt_want;
  logic pg_load;
  logic alloc;
  logic alloc_sid;
  logic [31:5] alloc_addr;
  logic [31:5] alloc_next;
  logic [31:5] strm_next_plus[STREAMS];

  logic req_fire;
  logic rsp_fire;
  logic [IDX_W-1:0] rsp_idx;

  // Drive the ports from flops
  assign pf_req_valid = pg_valid;
  assign pf_req_addr = pg_addr;
  assign pf_rsp_ready = rsp_ready_q;
  assign req_fire = pg_valid && pf_req_ready;
  assign rsp_fire = pf_rsp_valid && rsp_ready_q;
  assign rsp_idx = out_idx[out_rd];

  assign tgt_sid = ~cur_sid;

  // Count the packet ends of a fetch packet from the kept halfwords on
  // Every fetch packet of legal code holds at least one end, since a packet has at most eight
  // slots and a fetch packet at least eight, so a requested packet counts as one until its data
  // tells. The counts with and without a header are formed side by side and chosen last,
  // because the header check is the slowest part.
  function automatic logic [ENDS_COUNT_W-1:0] packet_ends(input logic [FETCH_BITS-1:0] data,
                                                          input logic [HALVES-1:0] keep);
    // Only the layout and p-bits of a header are read
    // verilator lint_off UNUSEDSIGNAL
    header_t hdr;
    // verilator lint_on UNUSEDSIGNAL
    logic [ENDS_COUNT_W-1:0] plain_count;
    logic [ENDS_COUNT_W-1:0] header_count;
    hdr = header_t'(data[FETCH_BITS-1-:XLEN]);
    plain_count = '0;
    header_count = '0;
    for (int w = 0; w < FETCH_WORDS; w++) begin
      logic plain_end;
      logic [1:0] word_ends;
      plain_end = !data[w*XLEN] && keep[2*w+1];
      plain_count = plain_count + ENDS_COUNT_W'(plain_end);
      if (w < FETCH_WORDS - 1) begin
        word_ends = hdr.layout[w] ?
            2'(!hdr.pbits[2*w] && keep[2*w]) + 2'(!hdr.pbits[2*w+1] && keep[2*w+1]) :
            2'(plain_end);
        header_count = header_count + ENDS_COUNT_W'(word_ends);
      end
    end

    // A header that marks no compact word makes every slot undefined, with its p-bit set
    return (hdr.sig != HEADER_SIG) ? plain_count : (hdr.layout == '0) ? '0 : header_count;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_ready_q <= 1'b0;
    end else begin
      rsp_ready_q <= 1'b1;
    end
  end

  // Streams dropped and restarted by this cycle's commands
  always_comb begin
    drop_sid = '0;
    restart_sid = '0;
    if (fbuf.redirect) begin
      drop_sid = '1;
      restart_sid[cur_sid] = 1'b1;
    end else if (fbuf.switch_tgt) begin
      drop_sid[cur_sid] = 1'b1;
    end else if (fbuf.tgt_start || fbuf.tgt_stop) begin
      drop_sid[tgt_sid] = 1'b1;
      restart_sid[tgt_sid] = fbuf.tgt_start;
    end
  end

  // Find an entry for the next request
  // Filled entries dropped by a redirect are reused at once, so a vector request never waits for
  // the buffer to drain.
  always_comb begin
    usable_count = '0;
    free_idx = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (ent_state[e] == ENT_FREE || (ent_state[e] == ENT_VALID && fbuf.redirect)) begin
        usable_count = usable_count + 1'b1;
        free_idx = IDX_W'(e);
      end
    end
  end

  // Order requests as DP will use them
  // Both budgets count execute packets, by their ends, because one fetch packet can hold anything
  // from part of one to fourteen. The current stream is fetched until its ends cover the packets
  // left before the target. The target is fetched until its ends cover five packets, so that the
  // switch cycle can serve the rest of its stream and the next target's start its own first.
  always_comb begin
    tgt_on = strm_active[tgt_sid];
    tgt_due = fbuf.tgt_left == '0;
    cur_room = ord_count[cur_sid] < COUNT_W'(ENTRIES - RESERVED);
    tgt_room = ord_count[tgt_sid] < COUNT_W'(ENTRIES - RESERVED);

    // A target that starts past its fetch packet's first word may need two for its first packet
    tgt_first_need = fbuf.tgt_start ? ((fbuf.tgt_addr[4:1] != '0) ? 2'd2 : 2'd1) : tgt_first_left;

    // Compare each stream's ends with its budget
    cur_gap = $signed({5'd0, fbuf.tgt_left}) - $signed({1'b0, ends_base[cur_sid]});
    tgt_gap = $signed((ENDS_W + 1)'(TGT_PACKETS)) - $signed({1'b0, ends_base[tgt_sid]});
    ahead_gap = $signed((ENDS_W + 1)'(AHEAD_PACKETS)) - $signed({1'b0, ends_base[cur_sid]});
    cur_short = $signed({3'd0, rsp_add[cur_sid]}) < cur_gap;
    tgt_short = $signed({3'd0, rsp_add[tgt_sid]}) < tgt_gap;
    ahead_short = $signed({3'd0, rsp_add[cur_sid]}) < ahead_gap;

    // Such a target's first request goes ahead of a current-stream request that the count asks
    // for only because it takes each outstanding fetch packet as one end. If the current stream
    // does need it, its loop lies in one more fetch packet than it has packets.
    tgt_urgent = (tgt_on || fbuf.tgt_start) && tgt_first_need == 2'd2 &&
        $signed({3'd0, rsp_add[cur_sid]}) > cur_gap - 2;

    // Without a target the current stream runs ahead by a bounded count, which leaves entries
    // for a target that a long loop's branch brings while the buffer holds code past its end
    cur_want = strm_active[cur_sid] && cur_room && !tgt_urgent &&
        (tgt_on ? !tgt_due && cur_short : ahead_short);
    tgt_want = tgt_on && tgt_room && (tgt_short || tgt_due);

    // Apply this cycle's commands
    if (fbuf.tgt_start) begin
      cur_want = strm_active[cur_sid] && cur_room && !tgt_due && !tgt_urgent && cur_short;
      tgt_want = 1'b1;
    end else if (fbuf.tgt_stop) begin
      cur_want = strm_active[cur_sid] && cur_room && ahead_short;
      tgt_want = 1'b0;
    end
    // A packet of undefined or chained slots is taken without an end and can leave the count
    // short by one. Starving twice with nothing requested also fetches, so that a wrong count
    // can cost cycles but never hang.
    if (fbuf.cur_starved && ord_count[cur_sid] == '0 && cur_room && !(tgt_on && tgt_due) &&
        (strm_ends[cur_sid] == '0 || starved_again_q)) begin
      cur_want = 1'b1;
    end
    if (fbuf.redirect) begin
      cur_want = 1'b1;
      tgt_want = 1'b0;
    end

    pg_load = !pg_valid || pf_req_ready;
    alloc = pg_load && usable_count != '0 && (cur_want || tgt_want);
    alloc_sid = cur_want ? cur_sid : tgt_sid;
    alloc_first = restart_sid[alloc_sid] || strm_fresh[alloc_sid];

    // Select the following address from increments formed beside the choice
    if (fbuf.redirect) begin
      alloc_addr = fbuf.redirect_addr[31:5];
      alloc_next = fbuf.redirect_addr[31:5] + 1'b1;
    end else if (!cur_want && fbuf.tgt_start) begin
      alloc_addr = fbuf.tgt_addr[31:5];
      alloc_next = fbuf.tgt_addr[31:5] + 1'b1;
    end else begin
      alloc_addr = strm_next[alloc_sid];
      alloc_next = strm_next_plus[alloc_sid];
    end
  end

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      strm_next_plus[s] = strm_next[s] + 1'b1;
    end
  end

  // Present the oldest packet of each stream
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      head_idx[s] = ord_idx[s][ord_rd[s]];
      fbuf.head_valid[s] = ord_count[s] != '0 && ent_state[head_idx[s]] == ENT_VALID;
      fbuf.head_data[s] = ent_data[head_idx[s]];
      fbuf.head_addr[s] = strm_head[s];
    end
  end

  assign fbuf.cur_sid = cur_sid;

  // Update entry states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        ent_state[e] <= ENT_FREE;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        entry_state_e state;
        state = ent_state[e];

        if (rsp_fire && rsp_idx == IDX_W'(e)) begin
          state = (state == ENT_PEND) ? ENT_VALID : ENT_FREE;
        end

        if (fbuf.pop[ent_sid[e]] && head_idx[ent_sid[e]] == IDX_W'(e) &&
            ent_state[e] == ENT_VALID) begin
          state = ENT_FREE;
        end

        if (drop_sid[ent_sid[e]]) begin
          if (state == ENT_VALID) state = ENT_FREE;
          else if (state == ENT_PEND) state = ENT_DROP;
        end

        if (alloc && free_idx == IDX_W'(e)) begin
          state = ENT_PEND;
        end

        ent_state[e] <= state;
      end
    end
  end

  // Capture entry tags and data
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (alloc && free_idx == IDX_W'(e)) begin
        ent_sid[e] <= alloc_sid;
        ent_first[e] <= alloc_first;
      end
      if (rsp_fire && rsp_idx == IDX_W'(e)) begin
        ent_data[e] <= pf_rsp_data;
      end
    end
  end

  // Advance streams
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_sid <= 1'b0;
      strm_active <= 2'b01;
      strm_next[0] <= {boot_addr, 4'd0};
      strm_next[1] <= '0;
      strm_head[0] <= {boot_addr, 4'd0};
      strm_head[1] <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (fbuf.pop[s]) strm_head[s] <= strm_head[s] + 1'b1;
        if (alloc && alloc_sid == 1'(s)) strm_next[s] <= alloc_next;
      end

      if (fbuf.redirect) begin
        strm_active[cur_sid] <= 1'b1;
        strm_active[tgt_sid] <= 1'b0;
        strm_head[cur_sid] <= fbuf.redirect_addr[31:5];
        if (!alloc) strm_next[cur_sid] <= fbuf.redirect_addr[31:5];
      end else if (fbuf.switch_tgt) begin
        cur_sid <= tgt_sid;
        strm_active[cur_sid] <= 1'b0;
      end else if (fbuf.tgt_start) begin
        strm_active[tgt_sid] <= 1'b1;
        strm_head[tgt_sid] <= fbuf.tgt_addr[31:5];
        if (!(alloc && alloc_sid == tgt_sid)) strm_next[tgt_sid] <= fbuf.tgt_addr[31:5];
      end else if (fbuf.tgt_stop) begin
        strm_active[tgt_sid] <= 1'b0;
      end
    end
  end

  // Count packet ends per stream
  // A response adds its fetch packet's ends in place of the one it was counted as, and each
  // packet DP takes removes one of the ends that have arrived. The first fetch packet of a
  // stream counts only from its start slot, and as nothing until it arrives.
  assign rsp_counted = rsp_fire && ent_state[rsp_idx] == ENT_PEND;
  assign rsp_start = ent_first[rsp_idx] ? strm_start[ent_sid[rsp_idx]] : '0;

  // Keep the ends from the start slot on, with a mask that comes from flops alone
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      rsp_keep[h] = OFFSET_W'(h) >= rsp_start;
    end
  end

  assign rsp_ends = packet_ends(pf_rsp_data, rsp_keep);

  // Take last cycle's request and the arriving fetch packet's ends into this cycle's choice
  // The choice compares the arriving ends with gaps formed from flops, so the response passes
  // no adder on its way to the request.
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic rsp_here;
      logic counted_here;
      logic replaced;
      rsp_here = rsp_counted && ent_sid[rsp_idx] == 1'(s);
      counted_here = counted_q && counted_sid_q == 1'(s);
      replaced = rsp_here && !ent_first[rsp_idx];
      ends_base[s] = strm_ends[s] + ENDS_W'(counted_here) - ENDS_W'(replaced);
      rsp_add[s] = rsp_here ? rsp_ends : '0;
      ends_now[s] = ends_base[s] + ENDS_W'(rsp_add[s]);
      pend_now[s] = strm_pend[s] + COUNT_W'(counted_here) - COUNT_W'(replaced);

      // Test ends_now > pend_now without a subtractor behind the packet-end count, the slowest
      // path. It holds because strm_ends never falls below strm_pend.
      ends_arrived[s] = strm_ends[s] != ENDS_W'(strm_pend[s]) || rsp_add[s] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_q <= 1'b0;
      starved_again_q <= 1'b0;
    end else begin
      counted_q <= alloc && !alloc_first && !drop_sid[alloc_sid];
      starved_again_q <= fbuf.cur_starved && !fbuf.redirect && !fbuf.switch_tgt;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) counted_sid_q <= alloc_sid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        strm_ends[s] <= '0;
        strm_pend[s] <= '0;
        strm_start[s] <= '0;
      end
      strm_fresh <= '0;
      tgt_first_left <= '0;
    end else begin
      if (fbuf.tgt_start || (alloc && alloc_sid == tgt_sid)) begin
        tgt_first_left <= (alloc && alloc_sid == tgt_sid && tgt_first_need != '0) ?
            tgt_first_need - 1'b1 : tgt_first_need;
      end

      for (int s = 0; s < STREAMS; s++) begin
        logic [ENDS_W-1:0] ends;
        ends = ends_now[s];
        // Undefined or chained slots are taken as a packet without an end. Such a packet must
        // leave the placeholders of outstanding requests alone, since their data may hold no end.
        if (fbuf.taken[s] && ends_arrived[s]) ends = ends - 1'b1;
        strm_ends[s] <= drop_sid[s] ? '0 : ends;
        strm_pend[s] <= drop_sid[s] ? '0 : pend_now[s];

        if (restart_sid[s]) begin
          strm_fresh[s] <= !(alloc && alloc_sid == 1'(s));
          strm_start[s] <= fbuf.redirect ? fbuf.redirect_addr[4:1] : fbuf.tgt_addr[4:1];
        end else if (alloc && alloc_sid == 1'(s)) begin
          strm_fresh[s] <= 1'b0;
        end
      end
    end
  end

  // Keep each stream's entries in request order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        ord_rd[s] <= '0;
        ord_wr[s] <= '0;
        ord_count[s] <= '0;
      end
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        logic push;
        logic pop;
        push = alloc && (alloc_sid == 1'(s));
        pop  = fbuf.pop[s] && (ord_count[s] != '0);
        if (drop_sid[s]) begin
          ord_rd[s] <= '0;
          ord_wr[s] <= push ? IDX_W'(1) : '0;
          ord_count[s] <= push ? COUNT_W'(1) : '0;
        end else begin
          if (pop) ord_rd[s] <= ord_rd[s] + 1'b1;
          if (push) ord_wr[s] <= ord_wr[s] + 1'b1;
          // Choose among counts formed beside the request choice
          if (push && !pop) ord_count[s] <= ord_count[s] + 1'b1;
          else if (pop && !push) ord_count[s] <= ord_count[s] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (alloc && (alloc_sid == 1'(s))) begin
        ord_idx[s][drop_sid[s]?IDX_W'(0) : ord_wr[s]] <= free_idx;
      end
    end
  end

  // Track outstanding requests for response routing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_rd <= '0;
      out_wr <= '0;
      out_count <= '0;
    end else begin
      if (req_fire) out_wr <= out_wr + 1'b1;
      if (rsp_fire) out_rd <= out_rd + 1'b1;
      out_count <= out_count + COUNT_W'(req_fire) - COUNT_W'(rsp_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) out_idx[out_wr] <= pg_idx;
  end

  // Hold the request until it is accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pg_valid <= 1'b0;
    end else if (pg_load) begin
      pg_valid <= alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (pg_load && alloc) begin
      pg_addr <= alloc_addr;
      pg_idx  <= free_idx;
    end
  end

endmodule
