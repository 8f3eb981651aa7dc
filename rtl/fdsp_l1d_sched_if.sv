// Bank claims, held entries and ordering decisions of one data port

interface fdsp_l1d_sched_if #(
    parameter int unsigned SEQ_BITS = 4
);
  import fdsp_l1d_pkg::*;

  localparam int unsigned AGE_BITS = SEQ_BITS + 1;
  localparam int unsigned SLOTS = 2;

  // Grant and age source
  logic gnt;
  logic [SEQ_BITS-1:0] seq;

  // C0 access
  logic c0_valid;
  logic [AGE_BITS-1:0] c0_age;
  logic [BANKS-1:0] c0_claim;
  row_t [1:0] c0_row;

  // M1 access
  logic m1_valid;
  logic [AGE_BITS-1:0] m1_age;
  logic [31:3] m1_addr;
  logic [7:0] m1_be;
  logic [63:0] m1_wdata;
  logic [BANKS-1:0] m1_claim;
  row_t [1:0] m1_row;
  logic m1_edge;
  logic m1_post;
  logic [BANK_BITS-1:0] m1_write_bank;
  logic m1_block;
  blk_kind_e m1_block_kind;
  logic m1_we;
  logic m1_ext;
  logic m1_reg;
  logic m1_fault;

  // Held entries
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_write;
  logic [SLOTS-1:0][AGE_BITS-1:0] slot_age;
  logic [SLOTS-1:0] slot_we;
  logic [SLOTS-1:0][31:3] slot_addr;
  logic [SLOTS-1:0][7:0] slot_be;
  logic [SLOTS-1:0][63:0] slot_wdata;
  logic [SLOTS-1:0][BANKS-1:0] slot_claim;
  row_t [SLOTS-1:0] slot_row;
  logic [SLOTS-1:0] slot_post;
  logic [SLOTS-1:0][BANK_BITS-1:0] slot_write_bank;
  logic [SLOTS-1:0] slot_ext;
  logic [SLOTS-1:0] slot_reg;
  logic held_next;
  logic held_cancelled_next;

  // Decisions
  logic replay;
  logic replay_slot;
  logic c0_pass;
  logic c0_cancel;
  logic m1_cancel;
  logic m1_blocked;
  logic m1_go;
  logic [SLOTS-1:0] slot_go;
  logic [SLOTS-1:0] slot_cancel;
  logic [SLOTS-1:0] slot_blocked;

  // Load data of a blocking load
  logic ret_valid;
  logic [63:0] ret_data;

  modport port(
      input gnt,
      input seq,
      output c0_valid,
      output c0_age,
      output c0_claim,
      output c0_row,
      output m1_valid,
      output m1_age,
      output m1_addr,
      output m1_be,
      output m1_wdata,
      output m1_claim,
      output m1_row,
      output m1_edge,
      output m1_post,
      output m1_write_bank,
      output m1_block,
      output m1_block_kind,
      output m1_we,
      output m1_ext,
      output m1_reg,
      output m1_fault,
      output slot_valid,
      output slot_write,
      output slot_age,
      output slot_we,
      output slot_addr,
      output slot_be,
      output slot_wdata,
      output slot_claim,
      output slot_row,
      output slot_post,
      output slot_write_bank,
      output slot_ext,
      output slot_reg,
      output held_next,
      output held_cancelled_next,
      input replay,
      input replay_slot,
      input c0_pass,
      input c0_cancel,
      input m1_cancel,
      input m1_blocked,
      input m1_go,
      input slot_go,
      input slot_cancel,
      input slot_blocked,
      input ret_valid,
      input ret_data
  );

  modport arb(
      output gnt,
      output seq,
      input c0_valid,
      input c0_age,
      input c0_claim,
      input c0_row,
      input m1_valid,
      input m1_age,
      input m1_addr,
      input m1_be,
      input m1_wdata,
      input m1_claim,
      input m1_row,
      input m1_edge,
      input m1_post,
      input m1_write_bank,
      input m1_block,
      input m1_block_kind,
      input m1_we,
      input m1_ext,
      input m1_reg,
      input m1_fault,
      input slot_valid,
      input slot_write,
      input slot_age,
      input slot_we,
      input slot_addr,
      input slot_be,
      input slot_wdata,
      input slot_claim,
      input slot_row,
      input slot_post,
      input slot_write_bank,
      input slot_ext,
      input slot_reg,
      input held_next,
      input held_cancelled_next,
      output replay,
      output replay_slot,
      output c0_pass,
      output c0_cancel,
      output m1_cancel,
      output m1_blocked,
      output m1_go,
      output slot_go,
      output slot_cancel,
      output slot_blocked,
      output ret_valid,
      output ret_data
  );
endinterface
