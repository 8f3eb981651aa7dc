// Fetch checker

module fdsp_fetch_checker #(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned RESERVED = 2,
    parameter int unsigned TGT_PACKETS = 4,
    parameter int unsigned AHEAD_PACKETS = 16,
    parameter int unsigned ENDS_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic pf_req_valid,
    input logic pf_req_ready,
    input logic [31:5] pf_req_addr,
    input logic pf_rsp_valid,
    input logic pf_rsp_ready,
    input logic [1:0] head_valid,
    input logic [1:0] pop,
    input logic alloc,
    input logic alloc_to_tgt,
    input logic tgt_start,
    input logic tgt_due,
    input logic switch_tgt,
    input logic tgt_stop,
    input logic tgt_on,
    input logic redirect,
    input logic [COUNT_W-1:0] usable_count,
    input logic [COUNT_W-1:0] held_cur,
    input logic [COUNT_W-1:0] held_tgt,
    input logic [COUNT_W-1:0] out_count,
    input logic [2:0] tgt_left,
    input logic [ENDS_W-1:0] cur_ends,
    input logic [ENDS_W-1:0] tgt_ends,
    input logic [1:0][ENDS_W-1:0] ends,
    input logic [1:0][COUNT_W-1:0] pend,
    input logic [1:0] counted_late,
    input logic [ENTRIES-1:0] entry_waiting,
    input logic [ENTRIES-1:0] entry_sid,
    input logic cur_starved,
    input logic rsp_entry_waiting
);

  localparam int unsigned SHADOW_W = 8;

  logic req_fire;
  logic rsp_fire;
  logic [SHADOW_W-1:0] outstanding;
  logic [1:0][SHADOW_W-1:0] waiting;

  assign req_fire = pf_req_valid && pf_req_ready;
  assign rsp_fire = pf_rsp_valid && pf_rsp_ready;

  // Count outstanding requests from the port alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + SHADOW_W'(req_fire) - SHADOW_W'(rsp_fire);
    end
  end

  // Count each stream's waiting entries that stand as one end
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      waiting[s] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        waiting[s] = waiting[s] + SHADOW_W'(entry_waiting[e] && entry_sid[e] == 1'(s));
      end
    end
  end

  // Port handshakes
  a_quiet_after_reset_edge :
  assert property (@(posedge clk) !rst_n |=> !pf_req_valid && !pf_rsp_ready);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_req_valid && !pf_req_ready |=> pf_req_valid && $stable(
      pf_req_addr
  ));

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      pf_req_valid
  ) && !(pf_req_valid && $isunknown(
      pf_req_addr
  )));

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_fire |-> outstanding != '0);

  a_response_to_waiting_entry :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_fire |-> rsp_entry_waiting);

  // Occupancy
  a_outstanding_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) <= ENTRIES);

  a_outstanding_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) SHADOW_W'(out_count) == outstanding);

  a_occupancy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_cur) + 32'(held_tgt) <= ENTRIES);

  a_request_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> usable_count != '0);

  // Each stream leaves the other two entries
  a_current_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_cur) <= ENTRIES - RESERVED);

  a_target_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_tgt) <= ENTRIES - RESERVED);

  // Each stream is fetched only while its packet ends fall short of its budget
  a_target_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc && alloc_to_tgt && !tgt_start && !tgt_due |-> 32'(tgt_ends) < TGT_PACKETS);

  a_current_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc && !alloc_to_tgt && tgt_on && !tgt_stop && !redirect && !cur_starved |->
      cur_ends < ENDS_W'(tgt_left));

  a_current_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc && !alloc_to_tgt && !tgt_on && !tgt_start && !redirect && !cur_starved |->
      32'(cur_ends) < AHEAD_PACKETS);

  // Eight fetch packets of fourteen slots bound the count
  a_ends_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(ends[0]) <= ENTRIES * 14 && 32'(ends[1]) <= ENTRIES * 14);

  // A request made last cycle is in the entries but not yet in the counts
  a_ends_cover_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(ends[0]) + 32'(counted_late[0]) >= 32'(waiting[0]) &&
      32'(ends[1]) + 32'(counted_late[1]) >= 32'(waiting[1]));

  a_requests_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(pend[0]) + 32'(counted_late[0]) == 32'(waiting[0]) &&
      32'(pend[1]) + 32'(counted_late[1]) == 32'(waiting[1]));

  // A switch finds the current stream's requests stopped, since its entries are dropped now
  a_no_request_for_dropped_stream :
  assert property (@(posedge clk) disable iff (!rst_n) switch_tgt |-> !(alloc && !alloc_to_tgt));

  a_switch_alone :
  assert property (@(posedge clk) disable iff (!rst_n) switch_tgt |-> !tgt_start && !tgt_stop);

  a_pop_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_valid) == '0);

endmodule

bind fdsp_fetch fdsp_fetch_checker #(
    .ENTRIES(ENTRIES),
    .COUNT_W(COUNT_W),
    .RESERVED(RESERVED),
    .TGT_PACKETS(TGT_PACKETS),
    .AHEAD_PACKETS(AHEAD_PACKETS),
    .ENDS_W(ENDS_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pf_req_valid(pf_req_valid),
    .pf_req_ready(pf_req_ready),
    .pf_req_addr(pf_req_addr),
    .pf_rsp_valid(pf_rsp_valid),
    .pf_rsp_ready(pf_rsp_ready),
    .head_valid(fbuf.head_valid),
    .pop(fbuf.pop),
    .alloc(alloc),
    .alloc_to_tgt(alloc_sid != cur_sid),
    .tgt_start(fbuf.tgt_start),
    .tgt_due(tgt_on && tgt_due),
    .switch_tgt(fbuf.switch_tgt),
    .tgt_stop(fbuf.tgt_stop),
    .tgt_on(tgt_on),
    .redirect(fbuf.redirect),
    .usable_count(usable_count),
    .held_cur(ord_count[cur_sid]),
    .held_tgt(ord_count[tgt_sid]),
    .out_count(out_count),
    .tgt_left(fbuf.tgt_left),
    .cur_ends(ends_now[cur_sid]),
    .tgt_ends(ends_now[tgt_sid]),
    .ends({strm_ends[1], strm_ends[0]}),
    .pend({strm_pend[1], strm_pend[0]}),
    .counted_late({counted_q && counted_sid_q, counted_q && !counted_sid_q}),
    .entry_waiting({
      ent_state[7] == ENT_PEND && !ent_first[7],
      ent_state[6] == ENT_PEND && !ent_first[6],
      ent_state[5] == ENT_PEND && !ent_first[5],
      ent_state[4] == ENT_PEND && !ent_first[4],
      ent_state[3] == ENT_PEND && !ent_first[3],
      ent_state[2] == ENT_PEND && !ent_first[2],
      ent_state[1] == ENT_PEND && !ent_first[1],
      ent_state[0] == ENT_PEND && !ent_first[0]
    }),
    .entry_sid({
      ent_sid[7], ent_sid[6], ent_sid[5], ent_sid[4], ent_sid[3], ent_sid[2], ent_sid[1], ent_sid[0]
    }),
    .cur_starved(fbuf.cur_starved),
    .rsp_entry_waiting(ent_state[rsp_idx] == ENT_PEND || ent_state[rsp_idx] == ENT_DROP)
);
