// .D unit

module fdsp_d_unit
  import fdsp_pkg::*;
#(
    parameter slot_e SLOT = SLOT_D1
) (
    input logic clk,
    input logic rst_n,
    // AMR bits 31:26 are not defined
    // verilator lint_off UNUSEDSIGNAL
    input logic [XLEN-1:0] amr,
    // verilator lint_on UNUSEDSIGNAL
    fdsp_issue_if.unit issue,
    fdsp_opnd_if.unit opnd,
    fdsp_wport_if.src wp_d,
    fdsp_lsq_if.d lsq
);

  localparam logic SIDE = SLOT[2];

  logic uop_valid;
  logic is_mem;
  logic is_store;
  logic dst_en;
  logic [4:0] dst_reg;
  logic base_en;
  logic [4:0] base_reg;
  logic commit;
  logic [7:0] op;
  mem_type_e mem_type;
  addr_mode_e mode;
  logic post_modify;
  logic [XLEN-1:0] base;
  logic [XLEN-1:0] offset;
  logic [XLEN-1:0] scaled_offset;
  logic [4:0] base_num;
  logic [7:0][1:0] reg_modes;
  amr_mode_e amr_mode;
  logic circular;
  logic [AMR_BK_W-1:0] block_n;
  logic [XLEN-1:0] block_mask;
  logic [XLEN-1:0] sum;
  logic [XLEN-1:0] modified_addr;
  logic [XLEN-1:0] access_addr;
  logic [XLEN-1:0] arith_result;
  logic result_valid;
  logic [4:0] result_reg;
  logic [XLEN-1:0] result_data;

  // Decode the E1 uop
  assign uop_valid = issue.e1_pkt.uop[SLOT].valid;
  assign is_mem = issue.e1_dec[SLOT].mem;
  assign is_store = issue.e1_dec[SLOT].store;
  assign dst_en = issue.e1_dec[SLOT].wr.en;
  assign dst_reg = issue.e1_dec[SLOT].wr.reg_num;
  assign base_en = issue.e1_dec[SLOT].wr_base.en;
  assign base_reg = issue.e1_dec[SLOT].wr_base.reg_num;
  assign commit = !issue.stall && issue.e1_pkt.valid && uop_valid && issue.e1_pred[SLOT] &&
      !issue.e1_kill;
  assign op = issue.e1_pkt.uop[SLOT].instr[F_OP_LO+:8];
  assign mem_type = issue.e1_dec[SLOT].mem_type;
  assign mode = issue.e1_dec[SLOT].mode;
  assign post_modify = (mode == AM_POST_REG) || (mode == AM_POST_CST);
  assign base = opnd.src2[XLEN-1:0];
  assign offset = opnd.src1[XLEN-1:0];

  // Scale the offset by the access size
  always_comb begin
    case (mem_type)
      LD_B, LD_BU: scaled_offset = offset;
      LD_H, LD_HU: scaled_offset = {offset[XLEN-2:0], 1'b0};
      LD_W, LD_NW: scaled_offset = {offset[XLEN-3:0], 2'b00};
      default: scaled_offset = {offset[XLEN-4:0], 3'b000};
    endcase
  end

  // Look up the addressing mode of the base register
  assign base_num = issue.e1_pkt.uop[SLOT].instr[F_SRC2_LO+:5];
  assign reg_modes = amr[15:0];
  assign amr_mode = amr_mode_e'(reg_modes[{SIDE, base_num[1:0]}]);
  assign circular = (base_num[4:2] == 3'b001) &&
      (amr_mode == AMR_CIRC_BK0 || amr_mode == AMR_CIRC_BK1);
  assign block_n = (amr_mode == AMR_CIRC_BK1) ? amr[AMR_BK1_LO+:AMR_BK_W] :
      amr[AMR_BK0_LO+:AMR_BK_W];

  // Mark the address bits inside the block, all of them when linear.
  // Encodings below 2 give 8-byte blocks, so bits 2:0 are always inside.
  always_comb begin
    block_mask = '1;
    if (circular) begin
      for (int i = 3; i < XLEN; i++) begin
        block_mask[i] = 5'(i) <= block_n;
      end
    end
  end

  // Add, then take the bits above the block from the base.
  // The mask depends only on AMR and the instruction, so it settles beside the adder.
  assign sum = base + scaled_offset;
  assign modified_addr = (base & ~block_mask) | (sum & block_mask);

  // Drop the low bits of aligned forms
  always_comb begin
    access_addr = post_modify ? base : modified_addr;
    case (mem_type)
      LD_H, LD_HU: access_addr[0] = 1'b0;
      LD_W: access_addr[1:0] = 2'b00;
      LD_DW: access_addr[2:0] = 3'b000;
      default: ;
    endcase
  end

  // Integer operations
  always_comb begin
    case (op)
      OP_DADD, OP_DADDK: arith_result = opnd.src2[XLEN-1:0] + opnd.src1[XLEN-1:0];
      OP_DSUB, OP_DSUBK: arith_result = opnd.src2[XLEN-1:0] - opnd.src1[XLEN-1:0];
      default: arith_result = opnd.src2[XLEN-1:0];
    endcase
  end

  // Hand the access to the load/store queue
  assign lsq.valid = commit && is_mem;
  assign lsq.store = is_store;
  assign lsq.mem_type = mem_type;
  assign lsq.addr = access_addr;
  assign lsq.block_mask = block_mask[XLEN-1:3];
  assign lsq.wdata = opnd.src3;
  assign lsq.dst = dst_reg;

  // Register the integer result or base update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else if (!issue.stall) begin
      result_valid <= commit && (is_mem ? base_en : dst_en);
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      result_reg  <= is_mem ? base_reg : dst_reg;
      result_data <= is_mem ? modified_addr : arith_result;
    end
  end

  assign wp_d.res.valid = result_valid;
  assign wp_d.res.reg_num = result_reg;
  assign wp_d.res.width = W32;
  assign wp_d.res.data = {{(128 - XLEN) {1'b0}}, result_data};

endmodule
