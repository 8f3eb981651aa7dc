// Data port checker

module fdsp_l1d_port_checker #(
    parameter int unsigned SLOTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic gnt,
    input logic we,
    input logic [31:3] addr,
    input logic [7:0] be,
    input logic [63:0] wdata,
    input logic rvalid,
    input logic m1_valid,
    input logic m1_cancel,
    input logic m1_blocked,
    input logic load_done,
    input logic ret_valid,
    input logic reg_valid,
    input logic fault_valid,
    input logic touch,
    input logic replay,
    input logic replay_slot,
    input logic [SLOTS-1:0] slot_valid,
    input logic [SLOTS-1:0] slot_write,
    input logic [SLOTS-1:0] keep,
    input logic m1_hold,
    input logic c0_hold
);

  localparam int unsigned OUTSTANDING_BITS = 4;
  localparam int unsigned REQUEST_BITS = 1 + 29 + 8 + 64;

  logic transfer;
  logic [REQUEST_BITS-1:0] request;
  logic [OUTSTANDING_BITS-1:0] loads_outstanding;
  logic [1:0] held_after;

  assign transfer = req && gnt;
  assign request = {we, addr, be, wdata};
  assign held_after = 2'(keep[0]) + 2'(keep[1]) + 2'(m1_hold) + 2'(c0_hold);

  // Count loads granted and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loads_outstanding <= '0;
    end else begin
      loads_outstanding <= loads_outstanding + OUTSTANDING_BITS'(transfer && !we) -
          OUTSTANDING_BITS'(rvalid);
    end
  end

  // Cluster side of the protocol
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req && !gnt |=> req && $stable(request));

  no_response_unasked :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> loads_outstanding != '0);

  no_grant_in_reset :
  assert property (@(posedge clk) !rst_n |=> !gnt && !rvalid);

  // One response source per cycle
  one_response_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_done && ret_valid));

  // Held entries
  held_at_most_two :
  assert property (@(posedge clk) disable iff (!rst_n) held_after <= 2'(SLOTS));

  replay_from_held_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay |-> slot_valid[replay_slot] && !slot_write[replay_slot]);

  no_grant_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid != '0 |-> !gnt);

  // Cancelled accesses take no effect
  cancelled_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      m1_valid && m1_cancel |-> !load_done && !reg_valid && !fault_valid && !touch);

  blocked_no_response :
  assert property (@(posedge clk) disable iff (!rst_n) m1_valid && m1_blocked |-> !load_done);

endmodule

bind fdsp_l1d_port fdsp_l1d_port_checker #(
    .SLOTS(SLOTS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .gnt(gnt),
    .we(we),
    .addr(addr),
    .be(be),
    .wdata(wdata),
    .rvalid(rvalid),
    .m1_valid(m1_valid),
    .m1_cancel(sched.m1_cancel),
    .m1_blocked(sched.m1_blocked),
    .load_done(load_done),
    .ret_valid(sched.ret_valid),
    .reg_valid(regs.valid),
    .fault_valid(fault.valid),
    .touch(tag.touch[0]),
    .replay(sched.replay),
    .replay_slot(sched.replay_slot),
    .slot_valid(slot_valid),
    .slot_write(slot_write),
    .keep(keep),
    .m1_hold(m1_hold),
    .c0_hold(c0_hold)
);
