// .M unit

module fdsp_m_unit
  import fdsp_pkg::*;
#(
    parameter slot_e SLOT = SLOT_M1
) (
    input logic clk,
    input logic rst_n,
    fdsp_issue_if.unit issue,
    fdsp_opnd_if.unit opnd,
    fdsp_wport_if.src wp_m,
    fdsp_acc_if.m acc,
    input logic sat_mode,
    output logic sat_event,
    input logic [FPCR_RM_W-1:0] fpcr_rm,
    output logic [FP_FLAGS_W-1:0] fp_flags
);

  localparam int unsigned NARROW_BITS = 36;
  localparam int unsigned WIDE_BITS = 64;

  // Instruction state carried down the stages
  typedef struct packed {
    logic [7:0] op;
    logic sat;
    logic [4:0] dst;
    width_e width;
  } stage_t;

  logic   active;
  logic   commit;
  stage_t e1_stage;

  // Commit rule of E1
  assign active = issue.e1_pkt.valid && issue.e1_pkt.uop[SLOT].valid && issue.e1_pred[SLOT];
  assign commit = active && !issue.stall && !issue.e1_kill && issue.e1_dec[SLOT].wr.en;

  // The lane mode in effect at issue applies, whatever LMR holds three cycles later
  assign e1_stage.op = issue.e1_pkt.uop[SLOT].instr[F_OP_LO+:8];
  assign e1_stage.sat = sat_mode;
  assign e1_stage.dst = issue.e1_dec[SLOT].wr.reg_num;
  assign e1_stage.width = issue.e1_dec[SLOT].wr.width;

  // E1: tile inputs
  logic [3:0][23:0] sig_a;
  logic [3:0][23:0] sig_b;
  logic [M_TILES-1:0][M_TILE_BITS-1:0] steer_a;
  logic [M_TILES-1:0][M_TILE_BITS-1:0] steer_b;
  logic [M_TILES-1:0][M_TILE_BITS-1:0] tile_a;
  logic [M_TILES-1:0][M_TILE_BITS-1:0] tile_b;
  logic [M_TILES-1:0] steer_negate;
  logic [M_TILES-1:0] tile_negate;
  logic e2_valid;
  stage_t e2_stage;

  fdsp_m_steer u_steer (
      .op(e1_stage.op),
      .window_swap(issue.e1_pkt.uop[SLOT].instr[F_SRC2_LO+1]),
      .src1(opnd.src1),
      .src2(opnd.src2),
      .sig_a(sig_a),
      .sig_b(sig_b),
      .tile_a(steer_a),
      .tile_b(steer_b),
      .tile_negate(steer_negate)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e2_valid <= 1'b0;
    end else if (!issue.stall) begin
      e2_valid <= commit;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      tile_a      <= steer_a;
      tile_b      <= steer_b;
      tile_negate <= steer_negate;
      e2_stage    <= e1_stage;
    end
  end

  // Decode word products a stage early, because the select fans out to every wide term of E3
  function automatic logic word_product_op(input logic [7:0] op);
    return op == OP_MPY32L4 || op == OP_MPY32RH4 || op == OP_MPY32F2 || op == OP_MPY32UF2 ||
        op == OP_FMPY4 || op == OP_FCMPY;
  endfunction

  // E2: tile products in carry-save form
  logic [M_TILES-1:0][M_PRODUCT_BITS-1:0] tile_sum;
  logic [M_TILES-1:0][M_PRODUCT_BITS-1:0] tile_carry;
  logic [M_TILES-1:0][M_PRODUCT_BITS-1:0] product_sum;
  logic [M_TILES-1:0][M_PRODUCT_BITS-1:0] product_carry;
  logic e3_valid;
  stage_t e3_stage;
  logic e3_word;

  for (genvar tile = 0; tile < M_TILES; tile++) begin : g_tile
    fdsp_m_tile u_tile (
        .a(tile_a[tile]),
        .b(tile_b[tile]),
        .negate(tile_negate[tile]),
        .sum(tile_sum[tile]),
        .carry(tile_carry[tile])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e3_valid <= 1'b0;
    end else if (!issue.stall) begin
      e3_valid <= e2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!issue.stall && e2_valid) begin
      product_sum   <= tile_sum;
      product_carry <= tile_carry;
      e3_stage      <= e2_stage;
      e3_word       <= word_product_op(e2_stage.op);
    end
  end

  // E3: sums, and the accumulator request
  logic [7:0][NARROW_BITS-1:0] reduce_narrow;
  logic [3:0][WIDE_BITS-1:0] reduce_wide;
  logic [7:0][NARROW_BITS-1:0] narrow;
  logic [3:0][WIDE_BITS-1:0] wide;
  logic e4_valid;
  stage_t e4_stage;

  fdsp_m_reduce #(
      .NARROW_BITS(NARROW_BITS),
      .WIDE_BITS  (WIDE_BITS)
  ) u_reduce (
      .op(e3_stage.op),
      .word_products(e3_word),
      .sum(product_sum),
      .carry(product_carry),
      .narrow(reduce_narrow),
      .wide(reduce_wide)
  );

  assign acc.req = e3_valid && m_accumulates(e3_stage.op);
  assign acc.reg_num = e3_stage.dst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e4_valid <= 1'b0;
    end else if (!issue.stall) begin
      e4_valid <= e3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!issue.stall && e3_valid) begin
      narrow   <= reduce_narrow;
      wide     <= reduce_wide;
      e4_stage <= e3_stage;
    end
  end

  // Binary32 lanes beside the integer stages, E1 to E4
  logic [127:0] fp_result;
  logic [FP_FLAGS_W-1:0] fp_lane_flags;

  fdsp_m_fp #(
      .WIDE_BITS(WIDE_BITS)
  ) u_fp (
      .clk(clk),
      .op(e1_stage.op),
      .rm(fpcr_rm),
      .src1(opnd.src1),
      .src2(opnd.src2),
      .sig_a(sig_a),
      .sig_b(sig_b),
      .load_e2(commit && m_is_fp(e1_stage.op)),
      .load_e3(!issue.stall && e2_valid && m_is_fp(e2_stage.op)),
      .load_e4(!issue.stall && e3_valid && m_is_fp(e3_stage.op)),
      .product(reduce_wide),
      .result(fp_result),
      .flags(fp_lane_flags)
  );

  // E4: fit to the lanes and register the result
  logic [127:0] result;
  logic saturated;
  logic res_valid;
  logic [4:0] res_reg;
  width_e res_width;
  logic [127:0] res_data;

  fdsp_m_fit #(
      .NARROW_BITS(NARROW_BITS),
      .WIDE_BITS  (WIDE_BITS)
  ) u_fit (
      .op(e4_stage.op),
      .sat_mode(e4_stage.sat),
      .narrow(narrow),
      .wide(wide),
      .accumulator(acc.data),
      .result(result),
      .saturated(saturated)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      sat_event <= 1'b0;
      fp_flags  <= '0;
    end else if (!issue.stall) begin
      res_valid <= e4_valid;
      sat_event <= e4_valid && saturated;
      fp_flags  <= (e4_valid && m_is_fp(e4_stage.op)) ? fp_lane_flags : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!issue.stall && e4_valid) begin
      res_reg   <= e4_stage.dst;
      res_width <= e4_stage.width;
      res_data  <= m_is_fp(e4_stage.op) ? fp_result : result;
    end
  end

  assign wp_m.res.valid = res_valid;
  assign wp_m.res.reg_num = res_reg;
  assign wp_m.res.width = res_width;
  assign wp_m.res.data = res_data;

endmodule
