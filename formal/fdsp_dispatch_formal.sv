// Dispatch harness with abstract expanded packets

module fdsp_dispatch_formal
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic cur_sid,
    input xpkt_t [1:0][1:0] xpkt,
    input logic [1:0] first_pos,
    input logic [1:0][3:0] slot_ptr,
    input logic hold,
    input logic flush,
    input logic redirect,
    input logic [31:0] redirect_addr,
    input logic tgt_due,
    input logic req_valid,
    input logic [31:0] req_addr,
    input logic [2:0] req_left
);

  localparam int unsigned SPAN = 2 * MAX_SLOTS;

  fdsp_fe_if fe ();
  fdsp_issue_if issue ();
  fdsp_dpctl_if dpctl ();
  logic packets_formed;
  logic sid;
  logic [PACKET_UNITS-1:0] valids;
  logic [PACKET_UNITS-1:0][31:0] instr;
  logic [PACKET_UNITS-1:0][31:0] addr;

  assign fe.cur_sid = cur_sid;
  assign fe.xpkt = xpkt;
  assign fe.first_pos = first_pos;
  assign fe.slot_ptr = slot_ptr;
  assign issue.stall = stall;
  assign dpctl.hold = hold;
  assign dpctl.flush = flush;
  assign dpctl.redirect = redirect;
  assign dpctl.redirect_addr = redirect_addr;
  assign dpctl.tgt_due = tgt_due;
  assign dpctl.req_valid = req_valid;
  assign dpctl.req_addr = req_addr;
  assign dpctl.req_left = req_left;

  fdsp_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fdsp_dispatch u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .fe(fe.dp),
      .issue(issue.dp),
      .dpctl(dpctl.dp)
  );

  // Keep each stream two consecutive fetch packets of 8 to 14 slots at rising offsets, the
  // pointer inside the first
  always_comb begin
    packets_formed = 1'b1;
    for (int s = 0; s < 2; s++) begin
      xpkt_t first;
      xpkt_t second;
      first  = xpkt[s][first_pos[s]];
      second = xpkt[s][!first_pos[s]];
      if (second.valid && !first.valid) packets_formed = 1'b0;
      if (second.valid && second.addr != first.addr + 1'b1) packets_formed = 1'b0;
      if (first.valid && slot_ptr[s] > first.count) packets_formed = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (xpkt[s][p].valid) begin
          if (xpkt[s][p].count < 4'(PACKET_UNITS) || xpkt[s][p].count > 4'(MAX_SLOTS)) begin
            packets_formed = 1'b0;
          end
          for (int j = 1; j < MAX_SLOTS; j++) begin
            if (j < xpkt[s][p].count &&
                xpkt[s][p].slot[j].offset <= xpkt[s][p].slot[j-1].offset) begin
              packets_formed = 1'b0;
            end
          end
        end
      end
    end
  end

  well_formed_packets :
  assume property (@(posedge clk) packets_formed);

  // Entries are taken in issue cycles only
  flush_in_issue_cycle :
  assume property (@(posedge clk) !flush || !stall);

  // Lay the stream's slots out in address order and read eight from the pointer
  assign sid = cur_sid ^ tgt_due;

  always_comb begin
    logic [SPAN-1:0] span_valid;
    logic [SPAN-1:0][31:0] span_instr;
    logic [SPAN-1:0][31:0] span_addr;
    xpkt_t first;
    xpkt_t second;
    first = xpkt[sid][first_pos[sid]];
    second = xpkt[sid][!first_pos[sid]];
    span_valid = '0;
    span_instr = '0;
    span_addr = '0;
    for (int j = 0; j < SPAN; j++) begin
      if (j < first.count) begin
        span_valid[j] = first.valid;
        span_instr[j] = first.slot[j%MAX_SLOTS].instr;
        span_addr[j]  = {first.addr, first.slot[j%MAX_SLOTS].offset, 1'b0};
      end else if (j - first.count < MAX_SLOTS) begin
        span_valid[j] = first.valid && second.valid;
        span_instr[j] = second.slot[(j-first.count)%MAX_SLOTS].instr;
        span_addr[j]  = {second.addr, second.slot[(j-first.count)%MAX_SLOTS].offset, 1'b0};
      end
    end
    for (int k = 0; k < PACKET_UNITS; k++) begin
      valids[k] = span_valid[slot_ptr[sid]+k];
      instr[k]  = span_instr[slot_ptr[sid]+k];
      addr[k]   = span_addr[slot_ptr[sid]+k];
    end
  end

  fdsp_dispatch_order_checker u_order (
      .clk(clk),
      .rst_n(rst_n),
      .stall(stall),
      .flush(flush),
      .take(fe.take),
      .valids(valids),
      .instr(instr),
      .addr(addr),
      .dc_pkt(issue.dc_pkt)
  );

endmodule
