// Dispatch harness with abstract expanded packets

module fdsp_dispatch_formal
  import fdsp_pkg::*;
#(
    parameter int POINTER = -1
) (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic cur_sid,
    input xpkt_t [1:0][1:0] xpkt_free,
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

  // Free bits of a slot: p-bit, side, unit, op bits 4:0 and the displacement's bits 1:0 and sign
  localparam logic [31:0] SLOT_FREE = 32'h0800_01FF;

  fdsp_fe_if fe ();
  fdsp_issue_if issue ();
  fdsp_dpctl_if dpctl ();
  xpkt_t [1:0][1:0] xpkt;
  logic packets_formed;
  logic sid;
  logic [PACKET_UNITS-1:0] valids;
  logic [PACKET_UNITS-1:0][31:0] instr;
  logic [PACKET_UNITS-1:0][31:0] addr;
  logic has_branch;
  logic [1:0] branch_takes_q;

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

  // Tie the other bits of every slot to 0
  // The words only pass through the window, so a few free bits show any misrouted slot, and
  // constant bits keep the window's multiplexers small enough for the solver.
  always_comb begin
    xpkt = xpkt_free;
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        for (int j = 0; j < MAX_SLOTS; j++) begin
          xpkt[s][p].slot[j].instr = xpkt_free[s][p].slot[j].instr & SLOT_FREE;
        end
      end
    end
  end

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

  // Fix the slot pointer of the stream read, one proof task for each value
  // With a fixed pointer the window's multiplexers reduce to a choice by the packet size, which
  // the solver can compare with the reference. Every property reads the pointer of one cycle
  // only, and a stall holds any DP state, so the tasks together cover every pointer sequence.
  if (POINTER >= 0) begin : g_pointer
    pointer_of_task :
    assume property (@(posedge clk) slot_ptr[cur_sid ^ tgt_due] == 4'(POINTER));
  end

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

  // Show a switch to the target stream right after two packets with branches
  always_comb begin
    logic chained;
    chained = 1'b1;
    has_branch = 1'b0;
    for (int k = 0; k < PACKET_UNITS; k++) begin
      if (chained && valids[k] && instr[k][F_UNIT_LO+:2] == UNIT_S &&
          instr[k][F_OP_LO+:3] == SFMT_BDISP) begin
        has_branch = 1'b1;
      end
      chained = chained && valids[k] && instr[k][0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      branch_takes_q <= '0;
    end else if (!stall) begin
      branch_takes_q <= {branch_takes_q[0], fe.take && !flush && has_branch};
    end
  end

  switch_after_branches :
  cover property (@(posedge clk) rst_n && fe.take && tgt_due && req_valid && &branch_takes_q);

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
