// Binary32 pipe of one .L or .S unit

module fdsp_fp_unit
  import fdsp_pkg::*;
#(
    parameter slot_e SLOT = SLOT_L1
) (
    input logic clk,
    input logic rst_n,
    fdsp_issue_if.unit issue,
    fdsp_opnd_if.unit opnd,
    fdsp_wport_if.src wp_fp,
    input logic [1:0] fpcr_rm,
    output logic [3:0] fp_flags
);

  localparam int unsigned LAST_STAGE = LAT_FP - 1;

  // Commit rule of E1
  logic [7:0] op;
  logic is_fp;
  logic commit;

  assign op = issue.e1_pkt.uop[SLOT].instr[F_OP_LO+:8];
  assign is_fp = ls_is_fp_op(op);
  assign commit = !issue.stall && issue.e1_pkt.valid && issue.e1_pkt.uop[SLOT].valid &&
      issue.e1_pred[SLOT] && !issue.e1_kill && is_fp;

  // Lanes, lane 0 also converts
  logic [31:0] lane_result[2];
  logic [ 3:0] lane_flags [2];

  fdsp_fp_lane #(
      .CONVERT(1'b1)
  ) u_lane0 (
      .clk(clk),
      .stall(issue.stall),
      .op(op[1:0]),
      .rm(fpcr_rm),
      .a(opnd.src2[31:0]),
      .b(opnd.src1[31:0]),
      .result(lane_result[0]),
      .flags(lane_flags[0])
  );

  fdsp_fp_lane #(
      .CONVERT(1'b0)
  ) u_lane1 (
      .clk(clk),
      .stall(issue.stall),
      .op(op[1:0]),
      .rm(fpcr_rm),
      .a(opnd.src2[63:32]),
      .b(opnd.src1[63:32]),
      .result(lane_result[1]),
      .flags(lane_flags[1])
  );

  // Destination through E2 to E4
  logic [LAST_STAGE:1] stage_valid;
  logic [4:0] stage_reg[LAST_STAGE:1];
  width_e stage_width[LAST_STAGE:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (!issue.stall) begin
      stage_valid <= {stage_valid[LAST_STAGE-1:1], commit};
    end
  end

  always_ff @(posedge clk) begin
    if (!issue.stall) begin
      stage_reg[1]   <= issue.e1_dec[SLOT].wr.reg_num;
      stage_width[1] <= issue.e1_dec[SLOT].wr.width;
      for (int i = 2; i <= LAST_STAGE; i++) begin
        stage_reg[i]   <= stage_reg[i-1];
        stage_width[i] <= stage_width[i-1];
      end
    end
  end

  // E4 flags, the high lane only for pairs
  logic pair;
  logic [3:0] flags;

  assign pair = stage_width[LAST_STAGE] == W64;
  assign flags = lane_flags[0] | (pair ? lane_flags[1] : 4'b0000);
  assign fp_flags = (stage_valid[LAST_STAGE] && !issue.stall) ? flags : 4'b0000;

  // Result register
  logic res_valid;
  logic [4:0] res_reg;
  width_e res_width;
  logic [63:0] res_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else if (!issue.stall) begin
      res_valid <= stage_valid[LAST_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (!issue.stall && stage_valid[LAST_STAGE]) begin
      res_reg   <= stage_reg[LAST_STAGE];
      res_width <= stage_width[LAST_STAGE];
      res_data  <= {pair ? lane_result[1] : 32'd0, lane_result[0]};
    end
  end

  assign wp_fp.res.valid = res_valid;
  assign wp_fp.res.reg_num = res_reg;
  assign wp_fp.res.width = res_width;
  assign wp_fp.res.data = {64'd0, res_data};

endmodule
