// Bank scheduling checker

module fdsp_l1d_bank_arb_checker
  import fdsp_l1d_pkg::*;
#(
    parameter int unsigned SEQ_BITS  = 4,
    parameter int unsigned CLAIMANTS = 8,
    parameter int unsigned SLOTS     = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [SEQ_BITS-1:0] grant_seq,
    input logic [CLAIMANTS-1:0][BANKS-1:0] claim,
    input logic [CLAIMANTS-1:0][SEQ_BITS:0] age,
    input logic [CLAIMANTS-1:0][BANKS-1:0] win,
    input logic [BANKS-1:0] bank_en,
    input logic [2*SLOTS-1:0] held_replay,
    input logic [2*SLOTS-1:0] held_write,
    input logic [2*SLOTS-1:0][SEQ_BITS:0] held_age,
    input logic [2*SLOTS-1:0][BANKS-1:0] held_claim,
    input logic [2*SLOTS-1:0] held_ext,
    input logic [2*SLOTS-1:0] held_post,
    input logic [2*SLOTS-1:0][31:3] held_addr,
    input logic [2:0] size_code,
    input logic [2*SLOTS-1:0] held_reg_write,
    input logic [SLOTS-1:0] slot_valid_a,
    input logic [SLOTS-1:0] slot_valid_b,
    input logic gnt_a,
    input logic gnt_b,
    input logic stall,
    input logic [1:0] op_state,
    input logic start,
    input logic done,
    input logic ret_valid,
    input logic [PORTS-1:0] post_valid,
    input logic [2:0] wbuf_free,
    input logic [3:0] accept,
    input logic [PORTS-1:0] c0_valid,
    input logic [PORTS-1:0] m1_valid,
    input logic [PORTS-1:0] m1_cancel,
    input logic [PORTS-1:0] m1_blocked,
    input logic [PORTS-1:0][SEQ_BITS:0] m1_age,
    input logic [PORTS-1:0] m1_we,
    input logic [PORTS-1:0] m1_ext,
    input logic [PORTS-1:0] m1_post,
    input logic [PORTS-1:0][31:3] m1_addr,
    input logic [PORTS-1:0] m1_reg,
    input logic [PORTS-1:0] m1_fault,
    input logic [PORTS-1:0] m1_edge,
    input logic [CLAIMANTS-1:0] store_go
);

  localparam logic [1:0] OP_IDLE = 2'd0;
  localparam logic [1:0] OP_RUNNING = 2'd2;
  localparam int unsigned M1_A = 2;
  localparam int unsigned M1_B = 3;
  localparam int unsigned SPAN = 2 ** (SEQ_BITS - 1);

  logic [BANKS-1:0][CLAIMANTS-1:0] users;
  logic [CLAIMANTS-1:0][SEQ_BITS-1:0] distance;
  logic [BANKS-1:0] oldest_wins;
  logic [BANKS-1:0] held_first;
  logic spans_ok;
  logic window;

  // Ordered classes of the M1 accesses
  logic [PORTS-1:0] effect;
  logic [PORTS-1:0] side;
  logic [PORTS-1:0] older_held_any;
  logic [PORTS-1:0] older_held_set;
  logic [PORTS-1:0] older_held_port;
  logic m1_same_set;
  logic [PORTS-1:0] older_held_reg_write;
  logic [PORTS-1:0] older_own_replay;
  logic [PORTS-1:0] older_in_m1;
  logic [PORTS-1:0] older_in_m1_waits;

  // Age order from the distance to the current grant cycle
  function automatic logic earlier(logic [SEQ_BITS-1:0] now, logic [SEQ_BITS:0] first,
                                   logic [SEQ_BITS:0] second);
    logic [SEQ_BITS-1:0] first_distance;
    logic [SEQ_BITS-1:0] second_distance;
    first_distance = now - first[SEQ_BITS:1];
    second_distance = now - second[SEQ_BITS:1];
    return first_distance > second_distance ||
        (first_distance == second_distance && !first[0] && second[0]);
  endfunction

  // Rank claimants by how many grant cycles ago they were granted, port A first in a cycle
  always_comb begin
    spans_ok = 1'b1;
    for (int i = 0; i < CLAIMANTS; i++) begin
      distance[i] = grant_seq - age[i][SEQ_BITS:1];
      if (claim[i] != '0 && distance[i] >= SEQ_BITS'(SPAN)) spans_ok = 1'b0;
    end
    for (int s = 0; s < 2 * SLOTS; s++) begin
      if ((held_replay[s] || held_write[s]) &&
          (grant_seq - held_age[s][SEQ_BITS:1]) >= SEQ_BITS'(SPAN)) begin
        spans_ok = 1'b0;
      end
    end

    for (int b = 0; b < BANKS; b++) begin
      oldest_wins[b] = 1'b1;
      for (int i = 0; i < CLAIMANTS; i++) begin
        users[b][i] = win[i][b];
        if (win[i][b]) begin
          for (int j = 0; j < CLAIMANTS; j++) begin
            if (claim[j][b] && j != i &&
                (distance[j] > distance[i] ||
                 (distance[j] == distance[i] && !age[j][0] && age[i][0]))) begin
              oldest_wins[b] = 1'b0;
            end
          end
        end
      end
    end
  end

  // Find winners younger than a held access that claims the same bank. A held load that runs C0
  // again claims from C0 in that cycle, decoded afresh, because a size change can move its
  // address above the SRAM part, where it claims no bank.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      held_first[b] = 1'b1;
      for (int s = 0; s < 2 * SLOTS; s++) begin
        for (int i = 0; i < CLAIMANTS; i++) begin
          if ((held_replay[s] || held_write[s]) && held_claim[s][b] && win[i][b] &&
              earlier(grant_seq, held_age[s], age[i])) begin
            held_first[b] = 1'b0;
          end
        end
      end
    end
  end

  assign window = start || op_state == OP_RUNNING;
  assign m1_same_set = set_of(size_code, m1_addr[0]) == set_of(size_code, m1_addr[1]);

  // Find older held and same-M1 accesses of each M1 access
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      effect[p] = m1_valid[p] && !m1_cancel[p];
      side[p] = m1_reg[p] || m1_fault[p];
      older_held_any[p] = 1'b0;
      older_held_set[p] = 1'b0;
      older_held_port[p] = 1'b0;
      older_held_reg_write[p] = 1'b0;
      older_own_replay[p] = 1'b0;
      for (int s = 0; s < 2 * SLOTS; s++) begin
        if ((held_replay[s] || held_write[s]) && earlier(grant_seq, held_age[s], m1_age[p])) begin
          older_held_any[p] = 1'b1;
          if (held_ext[s] && set_of(size_code, held_addr[s]) == set_of(size_code, m1_addr[p])) begin
            older_held_set[p] = 1'b1;
          end
          if (held_ext[s] && (held_replay[s] || held_post[s])) older_held_port[p] = 1'b1;
          if (held_reg_write[s]) older_held_reg_write[p] = 1'b1;
          if (held_replay[s] && s / SLOTS == p) older_own_replay[p] = 1'b1;
        end
      end
      older_in_m1[p] = m1_valid[0] && m1_valid[1] && earlier(grant_seq, m1_age[1-p], m1_age[p]);
      older_in_m1_waits[p] = older_in_m1[p] &&
          (m1_cancel[1-p] || (m1_edge[1-p] && !m1_blocked[1-p] && !store_go[M1_A+1-p]));
    end
  end

  // One user per bank, the oldest claimant
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    one_user_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(users[b]));

    claimed_bank_served :
    assert property (@(posedge clk) disable iff (!rst_n) (claim[0][b] || claim[1][b] ||
        claim[2][b] || claim[3][b] || claim[4][b] || claim[5][b] || claim[6][b] ||
        claim[7][b]) |-> users[b] != '0);

    oldest_claimant_wins :
    assert property (@(posedge clk) disable iff (!rst_n) oldest_wins[b]);

    held_claim_not_overtaken :
    assert property (@(posedge clk) disable iff (!rst_n) spans_ok |-> held_first[b]);
  end

  ages_within_span :
  assert property (@(posedge clk) disable iff (!rst_n) spans_ok);

  // Grants and stall
  no_grant_in_reset :
  assert property (@(posedge clk) !rst_n |=> !gnt_a && !gnt_b && !stall);

  grants_low_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) stall |-> !gnt_a && !gnt_b);

  grant_a_low_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid_a != '0 |-> !gnt_a);

  grant_b_low_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid_b != '0 |-> !gnt_b);

  stall_follows_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept != '0 |=> stall);

  // Blocking operations, one at a time, with the banks left to the miss unit
  one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accept));

  accept_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) accept != '0 |-> op_state == OP_IDLE);

  start_without_waiting_stores :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> held_write == '0);

  done_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> op_state == OP_RUNNING);

  return_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> op_state == OP_RUNNING);

  no_port_access_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      window |-> bank_en == '0 && c0_valid == '0 && m1_valid == '0 && post_valid == '0);

  // Cancelled and blocked accesses take no effect
  cancelled_a_no_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m1_cancel[0] || m1_blocked[0]) |-> !store_go[M1_A]);

  cancelled_b_no_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m1_cancel[1] || m1_blocked[1]) |-> !store_go[M1_B]);

  cancel_or_block :
  assert property (@(posedge clk) disable iff (!rst_n) (m1_cancel & m1_blocked) == '0);

  // Register accesses and faults wait for every older held access. External accesses wait for
  // an older held external one of their set, and misses, posts and uncached accesses for one
  // that can still reach the shared memory.
  for (genvar p = 0; p < PORTS; p++) begin : g_order
    side_effect_behind_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        spans_ok && effect[p] && side[p] |-> !older_held_any[p]);

    external_effect_behind_held_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        spans_ok && effect[p] && m1_ext[p] |-> !older_held_set[p]);

    external_port_behind_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        spans_ok && effect[p] && m1_ext[p] && m1_post[p] |-> !older_held_port[p]);

    any_effect_behind_held_register_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        spans_ok && effect[p] |-> !older_held_reg_write[p]);

    // Same M1: the younger waits for an older one that does not take effect now where they meet
    external_behind_waiting_m1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        spans_ok && older_in_m1_waits[p] && m1_ext[p] && m1_ext[1-p] &&
        (m1_same_set || (m1_post[p] && (m1_post[1-p] || m1_cancel[1-p]))) |-> !effect[p]);

    side_behind_waiting_m1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        spans_ok && older_in_m1_waits[p] && side[p] |-> !effect[p]);

    behind_register_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        spans_ok && older_in_m1[p] && m1_reg[1-p] && m1_we[1-p] |-> m1_cancel[p]);

    side_pair_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        spans_ok && older_in_m1[p] && side[1-p] && side[p] |-> m1_cancel[p]);

    // The SRAM part is held back only for port order, a blocking operation or a register write
    sram_not_held_for_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        spans_ok && m1_valid[p] && m1_cancel[p] && !m1_ext[p] && !side[p] |->
        older_own_replay[p] || older_held_reg_write[p] || accept != '0 ||
        (older_in_m1[p] && m1_reg[1-p] && m1_we[1-p]));

    // A cache hit is held back for order only by its own port, a register write, a blocking
    // operation or an older access of its set
    hit_not_held_for_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        spans_ok && m1_valid[p] && m1_cancel[p] && m1_ext[p] && !m1_post[p] && !side[p] |->
        older_own_replay[p] || older_held_reg_write[p] || older_held_set[p] || accept != '0 ||
        (older_in_m1[p] && m1_reg[1-p] && m1_we[1-p]) ||
        (older_in_m1_waits[p] && m1_ext[1-p] && m1_same_set));
  end

  // Write buffer entries
  posts_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      3'(post_valid[0]) + 3'(post_valid[1]) <= wbuf_free);

endmodule

bind fdsp_l1d_bank_arb fdsp_l1d_bank_arb_checker #(
    .SEQ_BITS (SEQ_BITS),
    .CLAIMANTS(CLAIMANTS),
    .SLOTS    (SLOTS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grant_seq(grant_seq),
    .claim(claim),
    .age(age),
    .win(win),
    .bank_en(bank.en),
    .held_replay(held_replay),
    .held_write(held_write),
    .held_age(held_age),
    .held_claim(claim[CLAIMANTS-1:CLAIMANTS-2*SLOTS]),
    .held_ext(held_ext),
    .held_post({sched_b.slot_post, sched_a.slot_post}),
    .held_addr({sched_b.slot_addr, sched_a.slot_addr}),
    .size_code(cfg.size_code),
    .held_reg_write({sched_b.slot_reg & sched_b.slot_we, sched_a.slot_reg & sched_a.slot_we}),
    .slot_valid_a(sched_a.slot_valid),
    .slot_valid_b(sched_b.slot_valid),
    .gnt_a(sched_a.gnt),
    .gnt_b(sched_b.gnt),
    .stall(stall),
    .op_state(op_state),
    .start(seq.start),
    .done(seq.done),
    .ret_valid(seq.ret_valid),
    .post_valid(seq.post_valid),
    .wbuf_free(seq.wbuf_free),
    .accept(accept),
    .c0_valid({sched_b.c0_valid, sched_a.c0_valid}),
    .m1_valid({sched_b.m1_valid, sched_a.m1_valid}),
    .m1_cancel(m1_cancel),
    .m1_blocked(m1_blocked),
    .m1_age({sched_b.m1_age, sched_a.m1_age}),
    .m1_we({sched_b.m1_we, sched_a.m1_we}),
    .m1_ext({sched_b.m1_ext, sched_a.m1_ext}),
    .m1_post({sched_b.m1_post, sched_a.m1_post}),
    .m1_addr({sched_b.m1_addr, sched_a.m1_addr}),
    .m1_reg({sched_b.m1_reg, sched_a.m1_reg}),
    .m1_fault({sched_b.m1_fault, sched_a.m1_fault}),
    .m1_edge({sched_b.m1_edge, sched_a.m1_edge}),
    .store_go(store_go)
);
