// L1 data memory bank scheduling

module fdsp_l1d_bank_arb
  import fdsp_l1d_pkg::*;
#(
    parameter int unsigned SEQ_BITS = 4
) (
    input logic clk,
    input logic rst_n,
    fdsp_l1d_sched_if.arb sched_a,
    fdsp_l1d_sched_if.arb sched_b,
    fdsp_l1d_bank_if.arb bank,
    fdsp_l1d_seq_if.ports seq,
    fdsp_l1d_cfg_if.user cfg,
    output logic stall
);

  localparam int unsigned AGE_BITS = SEQ_BITS + 1;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned HALF_BIT = BANK_BITS - 1;

  // Bank claimants
  localparam int unsigned CLAIMANTS = 8;
  localparam int unsigned C0_A = 0;
  localparam int unsigned C0_B = 1;
  localparam int unsigned M1_A = 2;
  localparam int unsigned M1_B = 3;
  localparam int unsigned SLOT_A = 4;
  localparam int unsigned SLOT_B = 6;

  // Blocking operation candidates
  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned CAND_M1_A = 0;
  localparam int unsigned CAND_M1_B = 1;
  localparam int unsigned CAND_POST_A = 2;
  localparam int unsigned CAND_POST_B = 3;

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_PENDING,
    OP_RUNNING
  } op_state_e;

  typedef struct packed {
    blk_kind_e kind;
    logic port;
    logic [31:3] addr;
    logic [7:0] be;
    logic [63:0] wdata;
  } op_t;

  // Age order: grant sequence, then port A before port B
  function automatic logic older(logic [AGE_BITS-1:0] first, logic [AGE_BITS-1:0] second);
    logic [SEQ_BITS-1:0] distance;
    distance = second[AGE_BITS-1:1] - first[AGE_BITS-1:1];
    if (distance == '0) return !first[0] && second[0];
    return !distance[SEQ_BITS-1];
  endfunction

  function automatic logic older_cycle(logic [AGE_BITS-1:0] first, logic [AGE_BITS-1:0] second);
    return first[AGE_BITS-1:1] != second[AGE_BITS-1:1] && older(first, second);
  endfunction

  logic [SEQ_BITS-1:0] grant_seq;
  op_state_e op_state;
  op_state_e op_state_next;
  op_t op;
  logic any_write_slot;

  // Claim table
  logic [CLAIMANTS-1:0] valid;
  logic [CLAIMANTS-1:0][BANKS-1:0] claim;
  logic [CLAIMANTS-1:0][AGE_BITS-1:0] age;
  row_t [CLAIMANTS-1:0][1:0] row;
  logic [CLAIMANTS-1:0][7:0] lanes;
  logic [CLAIMANTS-1:0][63:0] data;
  logic [CLAIMANTS-1:0][BANK_BITS-1:0] write_bank;
  logic [CLAIMANTS-1:0][CLAIMANTS-1:0] older_than;
  logic [CLAIMANTS-1:0][BANKS-1:0] win;
  logic [CLAIMANTS-1:0] won_all;
  logic [CLAIMANTS-1:0] standing;

  // Held entries of both ports, port A's first
  logic [2*SLOTS-1:0] held_replay;
  logic [2*SLOTS-1:0] held_write;
  logic [2*SLOTS-1:0] held_ext;
  logic [2*SLOTS-1:0] held_reg_write;
  logic [2*SLOTS-1:0] held_reach;
  logic [2*SLOTS-1:0][AGE_BITS-1:0] held_age;
  set_t [2*SLOTS-1:0] held_set;

  // Replay choice
  logic [PORTS-1:0] replay_ready;
  logic [PORTS-1:0] replay_slot;
  logic [PORTS-1:0][AGE_BITS-1:0] replay_age;
  logic [PORTS-1:0] replay_store;
  logic [PORTS-1:0] replay;
  logic [PORTS-1:0][SLOTS-1:0] replay_load;

  // M1 order
  logic [PORTS-1:0] m1_valid;
  logic [PORTS-1:0][AGE_BITS-1:0] m1_age;
  logic [PORTS-1:0] m1_side;
  logic [PORTS-1:0] m1_ext;
  logic [PORTS-1:0] m1_reg_write;
  logic [PORTS-1:0] m1_edge;
  logic [PORTS-1:0] m1_post;
  logic [PORTS-1:0] m1_block;
  set_t [PORTS-1:0] m1_set;
  logic [PORTS-1:0][2*SLOTS-1:0] same_set;
  logic m1_same_set;
  logic [PORTS-1:0] replay_older_any;
  logic [PORTS-1:0] held_cancel_any;
  logic [PORTS-1:0] held_cancel_post;
  logic [PORTS-1:0] held_cancel;
  logic [PORTS-1:0] m1_waits;
  logic [PORTS-1:0] m1_first;
  logic [PORTS-1:0] order_cancel;

  // Posts, one write-buffer channel per port
  logic [PORTS-1:0] m1_post_want;
  logic [PORTS-1:0][SLOTS-1:0] slot_post_want;
  logic [PORTS-1:0] channel;
  logic [PORTS-1:0] channel_m1;
  logic [PORTS-1:0] channel_slot;
  logic [PORTS-1:0][AGE_BITS-1:0] channel_age;
  logic [PORTS-1:0] room;
  logic [PORTS-1:0] channel_go;

  // Blocking operation choice
  logic [CANDIDATES-1:0] candidate;
  logic [CANDIDATES-1:0][AGE_BITS-1:0] candidate_age;
  op_t [CANDIDATES-1:0] candidate_op;
  logic [CANDIDATES-1:0] accept;
  logic accept_any;
  logic [AGE_BITS-1:0] blocker_age;
  op_t blocker_op;
  logic [PORTS-1:0] m1_blocking;
  logic [PORTS-1:0] m1_blocked;
  logic [PORTS-1:0] m1_cancel;
  logic [PORTS-1:0][SLOTS-1:0] slot_cancel;
  logic [PORTS-1:0][SLOTS-1:0] slot_blocked;
  logic [CLAIMANTS-1:0] store_go;
  logic [CLAIMANTS-1:0] store_write;

  logic [PORTS-1:0] transfer;
  logic held_cancelled;
  logic resuming;
  logic resuming_next;
  logic gnt_a_next;
  logic gnt_b_next;

  // Gather claimants
  always_comb begin
    valid[C0_A] = sched_a.c0_valid;
    valid[C0_B] = sched_b.c0_valid;
    valid[M1_A] = sched_a.m1_valid;
    valid[M1_B] = sched_b.m1_valid;
    claim[C0_A] = sched_a.c0_valid ? sched_a.c0_claim : '0;
    claim[C0_B] = sched_b.c0_valid ? sched_b.c0_claim : '0;
    claim[M1_A] = sched_a.m1_valid ? sched_a.m1_claim : '0;
    claim[M1_B] = sched_b.m1_valid ? sched_b.m1_claim : '0;
    age[C0_A] = sched_a.c0_age;
    age[C0_B] = sched_b.c0_age;
    age[M1_A] = sched_a.m1_age;
    age[M1_B] = sched_b.m1_age;
    row[C0_A] = sched_a.c0_row;
    row[C0_B] = sched_b.c0_row;
    row[M1_A] = sched_a.m1_row;
    row[M1_B] = sched_b.m1_row;
    lanes[C0_A] = '0;
    lanes[C0_B] = '0;
    lanes[M1_A] = sched_a.m1_be;
    lanes[M1_B] = sched_b.m1_be;
    data[C0_A] = '0;
    data[C0_B] = '0;
    data[M1_A] = sched_a.m1_wdata;
    data[M1_B] = sched_b.m1_wdata;
    write_bank[C0_A] = '0;
    write_bank[C0_B] = '0;
    write_bank[M1_A] = sched_a.m1_write_bank;
    write_bank[M1_B] = sched_b.m1_write_bank;
    standing[C0_A] = 1'b0;
    standing[C0_B] = 1'b0;
    standing[M1_A] = 1'b0;
    standing[M1_B] = 1'b0;

    // Held entries keep claiming until they take effect. A held load being replayed claims from
    // C0 under the same age, so its entry drops its own claim in that cycle.
    for (int j = 0; j < SLOTS; j++) begin
      valid[SLOT_A+j] = sched_a.slot_valid[j] && !replay_load[PORT_A][j];
      valid[SLOT_B+j] = sched_b.slot_valid[j] && !replay_load[PORT_B][j];
      standing[SLOT_A+j] = !sched_a.slot_write[j];
      standing[SLOT_B+j] = !sched_b.slot_write[j];
      claim[SLOT_A+j] = valid[SLOT_A+j] ? sched_a.slot_claim[j] : '0;
      claim[SLOT_B+j] = valid[SLOT_B+j] ? sched_b.slot_claim[j] : '0;
      age[SLOT_A+j] = sched_a.slot_age[j];
      age[SLOT_B+j] = sched_b.slot_age[j];
      row[SLOT_A+j] = {2{sched_a.slot_row[j]}};
      row[SLOT_B+j] = {2{sched_b.slot_row[j]}};
      lanes[SLOT_A+j] = sched_a.slot_be[j];
      lanes[SLOT_B+j] = sched_b.slot_be[j];
      data[SLOT_A+j] = sched_a.slot_wdata[j];
      data[SLOT_B+j] = sched_b.slot_wdata[j];
      write_bank[SLOT_A+j] = sched_a.slot_write_bank[j];
      write_bank[SLOT_B+j] = sched_b.slot_write_bank[j];
    end
  end

  // Give each bank to its oldest claimant
  always_comb begin
    for (int i = 0; i < CLAIMANTS; i++) begin
      for (int j = 0; j < CLAIMANTS; j++) begin
        older_than[i][j] = i != j && older(age[i], age[j]);
      end
    end

    for (int i = 0; i < CLAIMANTS; i++) begin
      for (int b = 0; b < BANKS; b++) begin
        win[i][b] = claim[i][b];
        for (int j = 0; j < CLAIMANTS; j++) begin
          if (claim[j][b] && older_than[j][i]) win[i][b] = 1'b0;
        end
      end
      won_all[i] = (claim[i] & ~win[i]) == '0;
    end
  end

  // Collect held entries
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      held_replay[j] = sched_a.slot_valid[j] && !sched_a.slot_write[j];
      held_replay[SLOTS+j] = sched_b.slot_valid[j] && !sched_b.slot_write[j];
      held_write[j] = sched_a.slot_valid[j] && sched_a.slot_write[j];
      held_write[SLOTS+j] = sched_b.slot_valid[j] && sched_b.slot_write[j];
      held_ext[j] = sched_a.slot_ext[j];
      held_ext[SLOTS+j] = sched_b.slot_ext[j];
      held_reg_write[j] = sched_a.slot_reg[j] && sched_a.slot_we[j];
      held_reg_write[SLOTS+j] = sched_b.slot_reg[j] && sched_b.slot_we[j];
      held_reach[j] = held_replay[j] || (held_write[j] && sched_a.slot_post[j]);
      held_reach[SLOTS+j] = held_replay[SLOTS+j] || (held_write[SLOTS+j] && sched_b.slot_post[j]);
      held_age[j] = sched_a.slot_age[j];
      held_age[SLOTS+j] = sched_b.slot_age[j];
      held_set[j] = set_of(cfg.size_code, sched_a.slot_addr[j]);
      held_set[SLOTS+j] = set_of(cfg.size_code, sched_b.slot_addr[j]);
    end
  end

  assign any_write_slot = |held_write;

  // Pick each port's oldest held access for replay
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic first;
      logic second;
      first = held_replay[p*SLOTS];
      second = held_replay[p*SLOTS+1];
      replay_ready[p] = first || second;
      replay_slot[p] = second && (!first || older(held_age[p*SLOTS+1], held_age[p*SLOTS]));
      replay_age[p] = held_age[p*SLOTS+32'(replay_slot[p])];
    end
    replay_store[PORT_A] = sched_a.slot_we[replay_slot[PORT_A]];
    replay_store[PORT_B] = sched_b.slot_we[replay_slot[PORT_B]];
  end

  // Replay in grant order. A port waits only for an older held store of the other port,
  // because that store claims its bank one edge after this port's load would.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      replay[p] = replay_ready[p] && op_state == OP_IDLE &&
          !(replay_ready[1-p] && replay_store[1-p] &&
            older_cycle(replay_age[1-p], replay_age[p]));
    end
  end

  // Mark held loads replaying from C0
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      replay_load[PORT_A][j] = replay[PORT_A] && replay_slot[PORT_A] == j[0] &&
          !sched_a.slot_we[j];
      replay_load[PORT_B][j] = replay[PORT_B] && replay_slot[PORT_B] == j[0] &&
          !sched_b.slot_we[j];
    end
  end

  assign sched_a.replay = replay[PORT_A];
  assign sched_b.replay = replay[PORT_B];
  assign sched_a.replay_slot = replay_slot[PORT_A];
  assign sched_b.replay_slot = replay_slot[PORT_B];

  // Hold back M1 effects that could overtake an older access on line state, the write queue,
  // the registers or the fault record
  assign m1_valid[PORT_A] = sched_a.m1_valid;
  assign m1_valid[PORT_B] = sched_b.m1_valid;
  assign m1_age[PORT_A] = sched_a.m1_age;
  assign m1_age[PORT_B] = sched_b.m1_age;
  assign m1_side[PORT_A] = sched_a.m1_reg || sched_a.m1_fault;
  assign m1_side[PORT_B] = sched_b.m1_reg || sched_b.m1_fault;
  assign m1_ext[PORT_A] = sched_a.m1_ext;
  assign m1_ext[PORT_B] = sched_b.m1_ext;
  assign m1_reg_write[PORT_A] = sched_a.m1_reg && sched_a.m1_we;
  assign m1_reg_write[PORT_B] = sched_b.m1_reg && sched_b.m1_we;
  assign m1_edge[PORT_A] = sched_a.m1_edge;
  assign m1_edge[PORT_B] = sched_b.m1_edge;
  assign m1_post[PORT_A] = sched_a.m1_post;
  assign m1_post[PORT_B] = sched_b.m1_post;
  assign m1_block[PORT_A] = sched_a.m1_block;
  assign m1_block[PORT_B] = sched_b.m1_block;
  assign m1_first[PORT_A] = older(m1_age[PORT_A], m1_age[PORT_B]);
  assign m1_first[PORT_B] = !m1_first[PORT_A];

  // Compare sets at the current size, since a held entry can outlive a size change
  assign m1_set[PORT_A] = set_of(cfg.size_code, sched_a.m1_addr);
  assign m1_set[PORT_B] = set_of(cfg.size_code, sched_b.m1_addr);
  assign m1_same_set = m1_set[PORT_A] == m1_set[PORT_B];

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int s = 0; s < 2 * SLOTS; s++) begin
        same_set[p][s] = held_set[s] == m1_set[p];
      end
    end
  end

  // Cancel behind an older held access: of the own port for response order, of either port
  // when the M1 access is a register access or faults, or when both are external and meet on a
  // set or on the way to the shared memory. A held register store holds back every younger
  // access, SRAM part included, because its write (SIZE, protection, attributes) must apply to
  // every access granted after it.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      replay_older_any[p] = 1'b0;
      held_cancel_any[p] = 1'b0;
      held_cancel_post[p] = 1'b0;
      for (int s = 0; s < 2 * SLOTS; s++) begin
        if (held_replay[s] && older(held_age[s], m1_age[p])) begin
          replay_older_any[p] = 1'b1;
          if (s / SLOTS == p) held_cancel_any[p] = 1'b1;
        end
        if ((held_replay[s] || held_write[s]) && older(held_age[s], m1_age[p])) begin
          if (m1_side[p] || held_reg_write[s] || (m1_ext[p] && held_ext[s] && same_set[p][s])) begin
            held_cancel_any[p] = 1'b1;
          end
          if (m1_ext[p] && held_ext[s] && held_reach[s]) held_cancel_post[p] = 1'b1;
        end
      end
    end
  end

  // Only the miss decision comes late in M1, so it joins the early terms last
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      held_cancel[p] = m1_valid[p] && (held_cancel_any[p] || (held_cancel_post[p] && m1_post[p]));
    end
  end

  // An M1 access that will not take every effect at this edge: cancelled, blocking, or a store
  // that yields its edge or finds the write buffer full. A store that yields counts because it
  // waits in a held entry from the next cycle.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      m1_waits[p] = held_cancel[p] || m1_block[p] ||
          (m1_edge[p] && !won_all[M1_A+p]) ||
          (m1_edge[p] && m1_post[p] && seq.wbuf_free == '0);
    end
  end

  // Order the accesses of one M1, the younger one waiting behind the older one
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic other;
      other = p == PORT_A ? 1'b1 : 1'b0;
      order_cancel[p] = held_cancel[p];
      if (m1_valid[p] && m1_valid[other] && m1_first[other]) begin
        if (m1_waits[other] && (m1_side[p] || (m1_ext[p] && m1_ext[other] && (m1_same_set ||
            (m1_post[p] && (m1_post[other] || held_cancel[other])))))) begin
          order_cancel[p] = 1'b1;
        end
        if (m1_reg_write[other] || (m1_side[other] && m1_side[p])) order_cancel[p] = 1'b1;
      end
    end
  end

  // Choose each port's posting store, held stores before the M1 store
  assign m1_post_want[PORT_A] = sched_a.m1_valid && sched_a.m1_edge && sched_a.m1_post &&
      won_all[M1_A] && !order_cancel[PORT_A];
  assign m1_post_want[PORT_B] = sched_b.m1_valid && sched_b.m1_edge && sched_b.m1_post &&
      won_all[M1_B] && !order_cancel[PORT_B];

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      slot_post_want[PORT_A][j] = held_write[j] && sched_a.slot_post[j] && won_all[SLOT_A+j];
      slot_post_want[PORT_B][j] = held_write[SLOTS+j] && sched_b.slot_post[j] &&
          won_all[SLOT_B+j];
    end

    for (int p = 0; p < PORTS; p++) begin
      logic take_second;
      take_second = slot_post_want[p][1] &&
          (!slot_post_want[p][0] || older(held_age[p*SLOTS+1], held_age[p*SLOTS]));
      channel_slot[p] = take_second;
      channel_m1[p] = !(|slot_post_want[p]) && m1_post_want[p];
      channel[p] = (|slot_post_want[p]) || m1_post_want[p];
      if (|slot_post_want[p]) begin
        channel_age[p] = held_age[p*SLOTS+32'(take_second)];
      end else begin
        channel_age[p] = m1_age[p];
      end
    end

    // Port B's post is queued behind port A's, so an older port B post goes alone
    if (channel[PORT_B] && older(channel_age[PORT_B], channel_age[PORT_A])) begin
      channel[PORT_A] = 1'b0;
      channel_m1[PORT_A] = 1'b0;
    end

    room[PORT_A] = seq.wbuf_free != '0;
    room[PORT_B] = channel[PORT_A] ? seq.wbuf_free > 3'd1 : seq.wbuf_free != '0;
  end

  // Collect blocking operations
  assign m1_blocking[PORT_A] = sched_a.m1_valid &&
      (sched_a.m1_block || (channel[PORT_A] && channel_m1[PORT_A] && !room[PORT_A]));
  assign m1_blocking[PORT_B] = sched_b.m1_valid &&
      (sched_b.m1_block || (channel[PORT_B] && channel_m1[PORT_B] && !room[PORT_B]));

  always_comb begin
    candidate[CAND_M1_A] = m1_blocking[PORT_A] && !order_cancel[PORT_A] &&
        !replay_older_any[PORT_A];
    candidate[CAND_M1_B] = m1_blocking[PORT_B] && !order_cancel[PORT_B] &&
        !replay_older_any[PORT_B];
    candidate_age[CAND_M1_A] = m1_age[PORT_A];
    candidate_age[CAND_M1_B] = m1_age[PORT_B];
    candidate_op[CAND_M1_A].kind = sched_a.m1_edge ? BLK_STORE_FULL : sched_a.m1_block_kind;
    candidate_op[CAND_M1_A].port = 1'b0;
    candidate_op[CAND_M1_A].addr = sched_a.m1_addr;
    candidate_op[CAND_M1_A].be = sched_a.m1_be;
    candidate_op[CAND_M1_A].wdata = sched_a.m1_wdata;
    candidate_op[CAND_M1_B].kind = sched_b.m1_edge ? BLK_STORE_FULL : sched_b.m1_block_kind;
    candidate_op[CAND_M1_B].port = 1'b1;
    candidate_op[CAND_M1_B].addr = sched_b.m1_addr;
    candidate_op[CAND_M1_B].be = sched_b.m1_be;
    candidate_op[CAND_M1_B].wdata = sched_b.m1_wdata;

    candidate[CAND_POST_A] = channel[PORT_A] && !channel_m1[PORT_A] && !room[PORT_A];
    candidate[CAND_POST_B] = channel[PORT_B] && !channel_m1[PORT_B] && !room[PORT_B];
    candidate_age[CAND_POST_A] = channel_age[PORT_A];
    candidate_age[CAND_POST_B] = channel_age[PORT_B];
    candidate_op[CAND_POST_A].kind = BLK_STORE_FULL;
    candidate_op[CAND_POST_A].port = 1'b0;
    candidate_op[CAND_POST_A].addr = sched_a.slot_addr[channel_slot[PORT_A]];
    candidate_op[CAND_POST_A].be = sched_a.slot_be[channel_slot[PORT_A]];
    candidate_op[CAND_POST_A].wdata = sched_a.slot_wdata[channel_slot[PORT_A]];
    candidate_op[CAND_POST_B].kind = BLK_STORE_FULL;
    candidate_op[CAND_POST_B].port = 1'b1;
    candidate_op[CAND_POST_B].addr = sched_b.slot_addr[channel_slot[PORT_B]];
    candidate_op[CAND_POST_B].be = sched_b.slot_be[channel_slot[PORT_B]];
    candidate_op[CAND_POST_B].wdata = sched_b.slot_wdata[channel_slot[PORT_B]];

    // A held store finding the buffer full waits instead while an older held access remains
    for (int c = CAND_POST_A; c <= CAND_POST_B; c++) begin
      for (int s = 0; s < 2 * SLOTS; s++) begin
        if (held_replay[s] && older(held_age[s], candidate_age[c])) candidate[c] = 1'b0;
      end
    end
  end

  // Accept the oldest blocking operation
  always_comb begin
    accept = '0;
    blocker_age = candidate_age[0];
    blocker_op = candidate_op[0];
    if (op_state == OP_IDLE) begin
      for (int c = 0; c < CANDIDATES; c++) begin
        accept[c] = candidate[c];
        for (int d = 0; d < CANDIDATES; d++) begin
          if (d != c && candidate[d] && older(candidate_age[d], candidate_age[c])) begin
            accept[c] = 1'b0;
          end
        end
      end
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      if (accept[c]) begin
        blocker_age = candidate_age[c];
        blocker_op  = candidate_op[c];
      end
    end
  end

  assign accept_any = |accept;

  // Cancel every access younger than the accepted operation
  assign m1_blocked[PORT_A] = accept[CAND_M1_A];
  assign m1_blocked[PORT_B] = accept[CAND_M1_B];

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      m1_cancel[p] = m1_valid[p] && !m1_blocked[p] &&
          (order_cancel[p] || m1_blocking[p] || (accept_any && older(blocker_age, m1_age[p])));
    end

    for (int j = 0; j < SLOTS; j++) begin
      slot_cancel[PORT_A][j] = sched_a.slot_valid[j] && accept_any &&
          older(blocker_age, sched_a.slot_age[j]);
      slot_cancel[PORT_B][j] = sched_b.slot_valid[j] && accept_any &&
          older(blocker_age, sched_b.slot_age[j]);
      slot_blocked[PORT_A][j] = accept[CAND_POST_A] && channel_slot[PORT_A] == j[0];
      slot_blocked[PORT_B][j] = accept[CAND_POST_B] && channel_slot[PORT_B] == j[0];
    end

    channel_go[PORT_A] = channel[PORT_A] && room[PORT_A] &&
        !(accept_any && older(blocker_age, channel_age[PORT_A]));
    channel_go[PORT_B] = channel[PORT_B] && room[PORT_B] &&
        !(accept_any && older(blocker_age, channel_age[PORT_B]));
  end

  // Let stores that won every claimed bank take effect
  always_comb begin
    store_go = '0;
    store_go[M1_A] = sched_a.m1_valid && sched_a.m1_edge && won_all[M1_A] &&
        !m1_cancel[PORT_A] && !m1_blocked[PORT_A] &&
        (!sched_a.m1_post || (channel_go[PORT_A] && channel_m1[PORT_A]));
    store_go[M1_B] = sched_b.m1_valid && sched_b.m1_edge && won_all[M1_B] &&
        !m1_cancel[PORT_B] && !m1_blocked[PORT_B] &&
        (!sched_b.m1_post || (channel_go[PORT_B] && channel_m1[PORT_B]));
    for (int j = 0; j < SLOTS; j++) begin
      store_go[SLOT_A+j] = held_write[j] && won_all[SLOT_A+j] && !slot_cancel[PORT_A][j] &&
          (!sched_a.slot_post[j] ||
           (channel_go[PORT_A] && !channel_m1[PORT_A] && channel_slot[PORT_A] == j[0]));
      store_go[SLOT_B+j] = held_write[SLOTS+j] && won_all[SLOT_B+j] &&
          !slot_cancel[PORT_B][j] &&
          (!sched_b.slot_post[j] ||
           (channel_go[PORT_B] && !channel_m1[PORT_B] && channel_slot[PORT_B] == j[0]));
    end

    store_write = '0;
    store_write[M1_A] = store_go[M1_A] && !sched_a.m1_post;
    store_write[M1_B] = store_go[M1_B] && !sched_b.m1_post;
    for (int j = 0; j < SLOTS; j++) begin
      store_write[SLOT_A+j] = store_go[SLOT_A+j] && !sched_a.slot_post[j];
      store_write[SLOT_B+j] = store_go[SLOT_B+j] && !sched_b.slot_post[j];
    end
  end

  assign sched_a.c0_pass = won_all[C0_A] && !accept_any;
  assign sched_b.c0_pass = won_all[C0_B] && !accept_any;
  assign sched_a.c0_cancel = accept_any;
  assign sched_b.c0_cancel = accept_any;
  assign sched_a.m1_cancel = m1_cancel[PORT_A];
  assign sched_b.m1_cancel = m1_cancel[PORT_B];
  assign sched_a.m1_blocked = m1_blocked[PORT_A];
  assign sched_b.m1_blocked = m1_blocked[PORT_B];
  assign sched_a.m1_go = store_go[M1_A];
  assign sched_b.m1_go = store_go[M1_B];

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      sched_a.slot_go[j] = store_go[SLOT_A+j];
      sched_b.slot_go[j] = store_go[SLOT_B+j];
      sched_a.slot_cancel[j] = slot_cancel[PORT_A][j];
      sched_b.slot_cancel[j] = slot_cancel[PORT_B][j];
      sched_a.slot_blocked[j] = slot_blocked[PORT_A][j];
      sched_b.slot_blocked[j] = slot_blocked[PORT_B][j];
    end
  end

  // Drive every bank from its winner: a load reads, a store writes its own bank. A standing
  // claim only keeps younger claimants off the bank and leaves it idle.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank.en[b] = 1'b0;
      bank.we[b] = 1'b0;
      bank.row[b] = '0;
      bank.lanes[b] = '0;
      bank.wdata[b] = '0;
      for (int i = 0; i < CLAIMANTS; i++) begin
        if (win[i][b] && !standing[i]) begin
          bank.row[b]   = row[i][b[HALF_BIT]];
          bank.lanes[b] = lanes[i];
          bank.wdata[b] = data[i];
          if (i == C0_A || i == C0_B) begin
            bank.en[b] = rst_n;
          end else if (store_write[i] && write_bank[i] == b[BANK_BITS-1:0]) begin
            bank.en[b] = rst_n;
            bank.we[b] = 1'b1;
          end
        end
      end
    end
  end

  // Post stores, port A's entry first
  always_comb begin
    seq.post_valid[PORT_A] = channel_go[PORT_A];
    seq.post_valid[PORT_B] = channel_go[PORT_B];
    if (channel_m1[PORT_A]) begin
      seq.post_addr[PORT_A] = sched_a.m1_addr;
      seq.post_be[PORT_A] = sched_a.m1_be;
      seq.post_wdata[PORT_A] = sched_a.m1_wdata;
    end else begin
      seq.post_addr[PORT_A] = sched_a.slot_addr[channel_slot[PORT_A]];
      seq.post_be[PORT_A] = sched_a.slot_be[channel_slot[PORT_A]];
      seq.post_wdata[PORT_A] = sched_a.slot_wdata[channel_slot[PORT_A]];
    end
    if (channel_m1[PORT_B]) begin
      seq.post_addr[PORT_B] = sched_b.m1_addr;
      seq.post_be[PORT_B] = sched_b.m1_be;
      seq.post_wdata[PORT_B] = sched_b.m1_wdata;
    end else begin
      seq.post_addr[PORT_B] = sched_b.slot_addr[channel_slot[PORT_B]];
      seq.post_be[PORT_B] = sched_b.slot_be[channel_slot[PORT_B]];
      seq.post_wdata[PORT_B] = sched_b.slot_wdata[channel_slot[PORT_B]];
    end
  end

  // Sequence blocking operations: accept, wait for older held stores, start, done
  always_comb begin
    op_state_next = op_state;
    case (op_state)
      OP_IDLE: if (accept_any) op_state_next = OP_PENDING;
      OP_PENDING: if (!any_write_slot) op_state_next = OP_RUNNING;
      OP_RUNNING: if (seq.done) op_state_next = OP_IDLE;
      default: op_state_next = OP_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_state <= OP_IDLE;
    end else begin
      op_state <= op_state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_any) begin
      op <= blocker_op;
    end
  end

  assign seq.start = op_state == OP_PENDING && !any_write_slot;
  assign seq.kind = op.kind;
  assign seq.port = op.port;
  assign seq.addr = op.addr;
  assign seq.be = op.be;
  assign seq.wdata = op.wdata;

  assign sched_a.ret_valid = seq.ret_valid && seq.ret_port == 1'b0;
  assign sched_b.ret_valid = seq.ret_valid && seq.ret_port == 1'b1;
  assign sched_a.ret_data = seq.ret_data;
  assign sched_b.ret_data = seq.ret_data;

  // Count grant cycles for the age of new accesses
  assign transfer[PORT_A] = sched_a.c0_valid && !replay[PORT_A];
  assign transfer[PORT_B] = sched_b.c0_valid && !replay[PORT_B];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_seq <= '0;
    end else if (|transfer) begin
      grant_seq <= grant_seq + 1'b1;
    end
  end

  assign sched_a.seq = grant_seq;
  assign sched_b.seq = grant_seq;

  // Grant while idle with nothing held. Both grants stay low until the accesses cancelled behind
  // a blocking operation have passed C0 again. An access cancelled only by the order rules keeps
  // its own port's grant low and leaves the other port's grant alone.
  assign held_cancelled = sched_a.held_cancelled_next || sched_b.held_cancelled_next;
  assign resuming_next = held_cancelled && (resuming || op_state_next != OP_IDLE);
  assign gnt_a_next = op_state_next == OP_IDLE && !sched_a.held_next && !resuming_next;
  assign gnt_b_next = op_state_next == OP_IDLE && !sched_b.held_next && !resuming_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_a.gnt <= 1'b0;
      sched_b.gnt <= 1'b0;
      resuming <= 1'b0;
      stall <= 1'b0;
    end else begin
      resuming <= resuming_next;
      sched_a.gnt <= gnt_a_next;
      sched_b.gnt <= gnt_b_next;
      stall <= op_state_next != OP_IDLE;
    end
  end

endmodule
