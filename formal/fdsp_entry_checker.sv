// Entry and branch checker

module fdsp_entry_checker
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic kill,
    input packet_t e1_pkt,
    input logic [1:0] br_valid,
    input br_kind_e [1:0] br_kind,
    input logic tgt_due,
    input logic flush,
    input logic redirect,
    input logic [31:0] redirect_addr,
    input logic [31:0] irq_state,
    input logic [31:0] nmi_state
);

  // Position j holds the branch whose target issues j issue cycles from now
  localparam int unsigned LAST = BQ_DEPTH + 1;

  logic [LAST:1] due_valid;
  br_kind_e [LAST:1] due_kind;
  logic [LAST:1] next_valid;
  br_kind_e [LAST:1] next_kind;
  logic issue;
  logic commits;
  logic pushed;
  br_kind_e pushed_kind;
  logic [31:0] saved;
  logic return_in_flight;
  logic return_conflict;
  logic boundary;
  logic boundary_q;
  logic in_flight_q;
  logic flush_q;
  logic [3:0] vector;
  logic interrupt_entry;

  assign issue = !stall;
  assign commits = issue && e1_pkt.valid && !kill;
  assign pushed = commits && (br_valid[0] || br_valid[1]);
  assign pushed_kind = br_valid[0] ? br_kind[0] : br_kind[1];

  // Take the saved state of the level the landing return restores
  assign saved = (due_kind[2] == BR_IRP) ? irq_state : nmi_state;

  // Age the branches of committed packets and install a return's saved state
  always_comb begin
    for (int j = 1; j < LAST; j++) begin
      next_valid[j] = due_valid[j+1];
      next_kind[j]  = due_kind[j+1];
    end
    next_valid[LAST] = 1'b0;
    next_kind[LAST]  = BR_NORMAL;
    if (pushed) begin
      next_valid[DELAY_SLOTS] = 1'b1;
      next_kind[DELAY_SLOTS]  = pushed_kind;
    end
    if (due_valid[2] && due_kind[2] != BR_NORMAL) begin
      for (int k = 1; k <= BQ_DEPTH; k++) begin
        next_valid[k+1] = saved[k-1];
        next_kind[k+1]  = br_kind_e'(saved[BQ_DEPTH+2*(k-1)+:2]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_valid <= '0;
      due_kind  <= '0;
    end else if (issue) begin
      due_valid <= kill ? '0 : next_valid;
      due_kind  <= kill ? '0 : next_kind;
    end
  end

  always_comb begin
    return_in_flight = 1'b0;
    for (int j = 1; j <= LAST; j++) begin
      if (due_valid[j] && due_kind[j] != BR_NORMAL) return_in_flight = 1'b1;
    end
  end

  assign return_conflict = (br_valid[0] || br_valid[1]) && return_in_flight;
  assign boundary = e1_pkt.valid && e1_pkt.nop_count != '0;

  // Keep the boundary state for the redirect that follows an entry
  always_ff @(posedge clk) begin
    boundary_q  <= boundary;
    in_flight_q <= return_in_flight;
    flush_q     <= rst_n && flush;
  end

  assign vector = redirect_addr[8:5];
  assign interrupt_entry = redirect && vector != 4'(VEC_EXC);

`ifdef FORMAL
  target_due_on_time :
  assert property (@(posedge clk) !rst_n || tgt_due == due_valid[2]);

  annulled_is_killed :
  assert property (@(posedge clk) !rst_n || !e1_pkt.valid ||
      !(e1_pkt.cause != CAUSE_NONE || return_conflict) || kill);

  interrupt_at_boundary :
  assert property (@(posedge clk) !rst_n || !interrupt_entry || flush_q && boundary_q);

  interrupt_outside_return :
  assert property (@(posedge clk) !rst_n || !interrupt_entry || !in_flight_q);
`else
  target_due_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_due == due_valid[2]);

  annulled_is_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      e1_pkt.valid && (e1_pkt.cause != CAUSE_NONE || return_conflict) |-> kill);

  interrupt_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) interrupt_entry |-> flush_q && boundary_q);

  interrupt_outside_return :
  assert property (@(posedge clk) disable iff (!rst_n) interrupt_entry |-> !in_flight_q);
`endif

endmodule
