// Controller cover points

module fdsp_l1d_cover
  import fdsp_l1d_pkg::*;
#(
    parameter int unsigned SEQ_BITS = 4
) (
    input logic clk,
    input logic rst_n,

    // Blocking operation accepted at the edge
    input logic found,
    input blk_kind_e found_kind,
    input logic found_port,

    // Accesses of each port, A in bit 0
    input logic [PORTS-1:0] c0_valid,
    input logic [PORTS-1:0] m1_valid,
    input logic [PORTS-1:0] m1_block,
    input logic [PORTS-1:0][1:0] slot_valid,
    input logic [PORTS-1:0][1:0] slot_we,

    // Claim table of the bank scheduler
    input logic [7:0][BANKS-1:0] claim,
    input logic [7:0][BANKS-1:0] win,
    input logic [7:0][SEQ_BITS:0] age,
    input logic [7:0] standing,

    // Faults offered to the record, bus first, then A and B
    input logic [2:0] fault_valid,
    input cause_e [2:0] fault_cause,
    input logic [PORTS-1:0] undefined,
    input logic record_valid,
    input logic clear,

    // Blocking operation started by the miss unit
    input logic start,
    input blk_kind_e start_kind,
    input logic [2:0] command,

    // Cache size and load hits
    input logic [2:0] size_code,
    input logic size_write,
    input logic [2:0] size_write_code,
    input logic [PORTS-1:0] load_hit
);

  localparam int unsigned CLAIMANTS = 8;
  localparam int unsigned FIRST_SLOT = 4;
  localparam int unsigned STORE_FIRST = 2;
  localparam int unsigned STORE_LAST = 3;

  typedef enum logic [1:0] {
    OTHER_IDLE,
    OTHER_ACTIVE,
    OTHER_HELD
  } other_e;

  logic other_port;
  logic [2:0] other_state;
  logic [CLAIMANTS-1:0] is_store;
  logic [CLAIMANTS-1:0] is_external;
  logic [CLAIMANTS-1:0] port_of;

  // Conflicts seen at this edge
  logic load_load;
  logic load_store;
  logic store_store;
  logic sram_sram;
  logic external_external;
  logic sram_external;
  logic same_cycle;
  logic older_held;
  logic standing_claim;
  logic same_port;
  logic partial;

  // Faults and sizes
  logic [15:0] cause_seen;
  logic [2:0] new_size;

  // Classify the other port at the blocking operation
  assign other_port = !found_port;

  always_comb begin
    other_state = '0;
    other_state[OTHER_IDLE] = !c0_valid[other_port] && !m1_valid[other_port] &&
        slot_valid[other_port] == '0;
    other_state[OTHER_ACTIVE] = c0_valid[other_port] || m1_valid[other_port];
    other_state[OTHER_HELD] = slot_valid[other_port] != '0;
  end

  // Describe each claimant of the table
  always_comb begin
    for (int i = 0; i < CLAIMANTS; i++) begin
      if (i < FIRST_SLOT) begin
        is_store[i] = i >= STORE_FIRST && i <= STORE_LAST;
        port_of[i] = i[0];
      end else begin
        port_of[i] = i >= FIRST_SLOT + 2;
        is_store[i] = slot_we[port_of[i]][i[0]];
      end
      is_external[i] = $countones(claim[i]) == 2;
    end
  end

  // Find every bank that one claimant wins against another
  always_comb begin
    load_load = 1'b0;
    load_store = 1'b0;
    store_store = 1'b0;
    sram_sram = 1'b0;
    external_external = 1'b0;
    sram_external = 1'b0;
    same_cycle = 1'b0;
    older_held = 1'b0;
    standing_claim = 1'b0;
    same_port = 1'b0;
    partial = 1'b0;
    for (int i = 0; i < CLAIMANTS; i++) begin
      partial |= (claim[i] & win[i]) != '0 && (claim[i] & ~win[i]) != '0;
    end
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < CLAIMANTS; w++) begin
        for (int l = 0; l < CLAIMANTS; l++) begin
          if (w != l && win[w][b] && claim[l][b]) begin
            load_load |= !is_store[w] && !is_store[l];
            load_store |= is_store[w] != is_store[l];
            store_store |= is_store[w] && is_store[l];
            sram_sram |= !is_external[w] && !is_external[l];
            external_external |= is_external[w] && is_external[l];
            sram_external |= is_external[w] != is_external[l];
            same_cycle |= age[w][SEQ_BITS:1] == age[l][SEQ_BITS:1];
            older_held |= w >= FIRST_SLOT && !standing[w] && age[w][SEQ_BITS:1] != age[l][SEQ_BITS:1];
            standing_claim |= w >= FIRST_SLOT && standing[w];
            same_port |= port_of[w] == port_of[l];
          end
        end
      end
    end
  end

  // Gather fault causes
  always_comb begin
    cause_seen = '0;
    for (int s = 0; s < 3; s++) begin
      if (fault_valid[s]) cause_seen[fault_cause[s]] = 1'b1;
    end
    if (undefined != '0) cause_seen[CAUSE_UNDEFINED_REG] = 1'b1;
  end

  assign new_size = size_clamp(size_write_code);

  // Load miss against the other port
  cp_load_miss_other_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_LOAD_MISS && other_state[OTHER_IDLE]);
  cp_load_miss_other_active :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_LOAD_MISS && other_state[OTHER_ACTIVE]);
  cp_load_miss_other_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_LOAD_MISS && other_state[OTHER_HELD]);

  // Uncached load against the other port
  cp_uncached_other_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_LOAD_UNCACHED && other_state[OTHER_IDLE]);
  cp_uncached_other_active :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_LOAD_UNCACHED && other_state[OTHER_ACTIVE]);
  cp_uncached_other_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_LOAD_UNCACHED && other_state[OTHER_HELD]);

  // Store into a full write buffer against the other port
  cp_store_full_other_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_STORE_FULL && other_state[OTHER_IDLE]);
  cp_store_full_other_active :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_STORE_FULL && other_state[OTHER_ACTIVE]);
  cp_store_full_other_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_STORE_FULL && other_state[OTHER_HELD]);

  // SIZE write against the other port
  cp_size_write_other_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_SIZE && other_state[OTHER_IDLE]);
  cp_size_write_other_active :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_SIZE && other_state[OTHER_ACTIVE]);
  cp_size_write_other_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_SIZE && other_state[OTHER_HELD]);

  // MAINT_CMD write against the other port
  cp_maint_write_other_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_MAINT && other_state[OTHER_IDLE]);
  cp_maint_write_other_active :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_MAINT && other_state[OTHER_ACTIVE]);
  cp_maint_write_other_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_MAINT && other_state[OTHER_HELD]);

  // Blocking loads or register stores of both ports in one M1
  cp_blocking_both_ports :
  cover property (@(posedge clk) disable iff (!rst_n) found && m1_valid == '1 && m1_block == '1);

  // Bank conflicts by access kind
  cp_conflict_load_load :
  cover property (@(posedge clk) disable iff (!rst_n) load_load);
  cp_conflict_load_store :
  cover property (@(posedge clk) disable iff (!rst_n) load_store);
  cp_conflict_store_store :
  cover property (@(posedge clk) disable iff (!rst_n) store_store);

  // Bank conflicts by address class
  cp_conflict_sram :
  cover property (@(posedge clk) disable iff (!rst_n) sram_sram);
  cp_conflict_external :
  cover property (@(posedge clk) disable iff (!rst_n) external_external);
  cp_conflict_sram_external :
  cover property (@(posedge clk) disable iff (!rst_n) sram_external);

  // Bank conflicts by the winner's age and claim
  cp_conflict_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) same_cycle);
  cp_conflict_older_held :
  cover property (@(posedge clk) disable iff (!rst_n) older_held);
  cp_conflict_standing :
  cover property (@(posedge clk) disable iff (!rst_n) standing_claim);
  cp_conflict_same_port :
  cover property (@(posedge clk) disable iff (!rst_n) same_port);
  cp_conflict_one_of_two :
  cover property (@(posedge clk) disable iff (!rst_n) partial);

  // Fault causes
  cp_fault_read_denied :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[CAUSE_READ_DENIED]);
  cp_fault_write_denied :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[CAUSE_WRITE_DENIED]);
  cp_fault_above_sram :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[CAUSE_ABOVE_SRAM]);
  cp_fault_undefined_reg :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[CAUSE_UNDEFINED_REG]);
  cp_fault_fill_error :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[CAUSE_FILL_ERROR]);
  cp_fault_uncached_error :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[CAUSE_UNCACHED_ERROR]);
  cp_fault_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[CAUSE_WRITE_ERROR]);
  cp_fault_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) record_valid && !clear && cause_seen != '0);
  cp_fault_with_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear && cause_seen != '0);

  // Maintenance commands as the miss unit starts them
  cp_maint_none :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == BLK_MAINT && command == 3'd0);
  cp_maint_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == BLK_MAINT && command == 3'd1);
  cp_maint_invalidate :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == BLK_MAINT && command == 3'd2);
  cp_maint_writeback_invalidate :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == BLK_MAINT && command == 3'd3);
  cp_maint_block_none :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == BLK_MAINT && command == 3'd4);
  cp_maint_block_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == BLK_MAINT && command == 3'd5);
  cp_maint_block_invalidate :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == BLK_MAINT && command == 3'd6);
  cp_maint_block_writeback_invalidate :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == BLK_MAINT && command == 3'd7);

  // Size switches, and a size change started with a code above 4
  cp_switch_to_0k :
  cover property (@(posedge clk) disable iff (!rst_n) size_write && new_size == SIZE_0K);
  cp_switch_to_4k :
  cover property (@(posedge clk) disable iff (!rst_n) size_write && new_size == SIZE_4K);
  cp_switch_to_8k :
  cover property (@(posedge clk) disable iff (!rst_n) size_write && new_size == SIZE_8K);
  cp_switch_to_16k :
  cover property (@(posedge clk) disable iff (!rst_n) size_write && new_size == SIZE_16K);
  cp_switch_to_32k :
  cover property (@(posedge clk) disable iff (!rst_n) size_write && new_size == SIZE_32K);
  cp_size_code_above_32k :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && start_kind == BLK_SIZE && command > SIZE_32K);

  // Work at each cache size: uncached loads at 0 KB, load hits at the others
  cp_size_0k_uncached :
  cover property (@(posedge clk) disable iff (!rst_n)
      found && found_kind == BLK_LOAD_UNCACHED && size_code == SIZE_0K);
  cp_size_4k_hit :
  cover property (@(posedge clk) disable iff (!rst_n) load_hit != '0 && size_code == SIZE_4K);
  cp_size_8k_hit :
  cover property (@(posedge clk) disable iff (!rst_n) load_hit != '0 && size_code == SIZE_8K);
  cp_size_16k_hit :
  cover property (@(posedge clk) disable iff (!rst_n) load_hit != '0 && size_code == SIZE_16K);
  cp_size_32k_hit :
  cover property (@(posedge clk) disable iff (!rst_n) load_hit != '0 && size_code == SIZE_32K);

endmodule

bind fdsp_l1d fdsp_l1d_cover #(
    .SEQ_BITS(SEQ_BITS)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .found(u_bank_arb.accept_any),
    .found_kind(u_bank_arb.blocker_op.kind),
    .found_port(u_bank_arb.blocker_op.port),
    .c0_valid({sched_b.c0_valid, sched_a.c0_valid}),
    .m1_valid({sched_b.m1_valid, sched_a.m1_valid}),
    .m1_block({sched_b.m1_block, sched_a.m1_block}),
    .slot_valid({sched_b.slot_valid, sched_a.slot_valid}),
    .slot_we({sched_b.slot_we, sched_a.slot_we}),
    .claim(u_bank_arb.claim),
    .win(u_bank_arb.win),
    .age(u_bank_arb.age),
    .standing(u_bank_arb.standing),
    .fault_valid({fault_b.valid, fault_a.valid, fault_bus.valid}),
    .fault_cause({fault_b.cause, fault_a.cause, fault_bus.cause}),
    .undefined({u_regs.undefined_b, u_regs.undefined_a}),
    .record_valid(u_regs.record.valid),
    .clear(u_regs.clear),
    .start(seq.start),
    .start_kind(seq.kind),
    .command(seq.wdata[2:0]),
    .size_code(cfg.size_code),
    .size_write(cfg.size_write),
    .size_write_code(cfg.size_write_code),
    .load_hit({u_port_b.load_done && u_port_b.hit, u_port_a.load_done && u_port_a.hit})
);
