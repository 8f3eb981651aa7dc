// .L and .S unit

module fdsp_ls_unit
  import fdsp_pkg::*;
#(
    parameter slot_e SLOT = SLOT_L1,
    parameter logic  IS_S = 1'b0
) (
    input logic clk,
    input logic rst_n,
    fdsp_issue_if.unit issue,
    fdsp_opnd_if.unit opnd,
    fdsp_wport_if.src wp_int,
    fdsp_ctl_if.sunit ctl,
    input logic sat_mode,
    output logic sat_event
);

  typedef enum logic [1:0] {
    MOVE_NONE,
    MOVE_MVK,
    MOVE_MVKH,
    MOVE_MVC
  } move_e;

  logic [7:0] dc_op;
  logic dc_special;
  move_e dc_move;
  move_e move;
  logic write_en;
  logic [4:0] write_reg;
  width_e write_width;
  logic active;
  logic commit;

  // Decode the DC uop
  assign dc_op = issue.dc_pkt.uop[SLOT].instr[F_OP_LO+:8];
  assign dc_special = IS_S && dc_op[2:0] >= SFMT_MVKH;

  always_comb begin
    dc_move = MOVE_NONE;
    if (IS_S && dc_special && dc_op[2:0] == SFMT_MVK) dc_move = MOVE_MVK;
    if (IS_S && dc_special && dc_op[2:0] == SFMT_MVKH) dc_move = MOVE_MVKH;
    if (IS_S && !dc_special && dc_op == OP_MVCFR) dc_move = MOVE_MVC;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move <= MOVE_NONE;
    end else if (!issue.stall) begin
      move <= dc_move;
    end
  end

  // Commit rule of E1
  // Leave binary32 results to the binary32 pipe
  assign write_en = issue.e1_dec[SLOT].wr.en && !ls_is_fp_op(
      issue.e1_pkt.uop[SLOT].instr[F_OP_LO+:8]
  );
  assign write_reg = issue.e1_dec[SLOT].wr.reg_num;
  assign write_width = issue.e1_dec[SLOT].wr.width;
  assign active = issue.e1_pkt.valid && issue.e1_pkt.uop[SLOT].valid && issue.e1_pred[SLOT];
  assign commit = active && !issue.stall && !issue.e1_kill;

  // Integer datapath
  logic [63:0] lane_result;
  logic lane_saturated;

  fdsp_ls_lanes u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .stall(issue.stall),
      .dc_enable(!dc_special && dc_move == MOVE_NONE),
      .dc_op(dc_op),
      .sat_mode(sat_mode),
      .src1(opnd.src1[63:0]),
      .src2(opnd.src2[63:0]),
      .result(lane_result),
      .saturated(lane_saturated)
  );

  // Merge the .S moves, which leave the lane result at zero
  logic [31:0] move_word;
  logic [63:0] result;

  always_comb begin
    case (move)
      MOVE_MVK:  move_word = issue.e1_dec[SLOT].cst;
      MOVE_MVKH: move_word = {issue.e1_dec[SLOT].cst[31:16], opnd.src2[15:0]};
      MOVE_MVC:  move_word = ctl.rd_data;
      default:   move_word = '0;
    endcase
  end

  assign result = lane_result | {32'd0, move_word};

  // Result register and its saturation event
  logic res_valid;
  logic [4:0] res_reg;
  width_e res_width;
  logic [63:0] res_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      sat_event <= 1'b0;
    end else if (!issue.stall) begin
      res_valid <= commit && write_en;
      sat_event <= commit && lane_saturated;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      res_reg   <= write_reg;
      res_width <= write_width;
      res_data  <= result;
    end
  end

  assign wp_int.res.valid = res_valid;
  assign wp_int.res.reg_num = res_reg;
  assign wp_int.res.width = res_width;
  assign wp_int.res.data = {64'd0, res_data};

  // Branches and control registers
  if (IS_S) begin : g_control
    localparam logic SIDE = SLOT[2];

    branch_e branch;
    logic mvc_to;
    logic [4:0] ctl_num;

    assign branch = issue.e1_dec[SLOT].branch;
    assign mvc_to = issue.e1_dec[SLOT].mvc_to;
    assign ctl_num = issue.e1_dec[SLOT].ctl_num;

    assign ctl.br_valid = active && branch != BRK_NONE;
    assign ctl.br_kind = (branch == BRK_IRP) ? BR_IRP : (branch == BRK_NRP) ? BR_NRP : BR_NORMAL;
    assign ctl.br_target = (branch == BRK_REG) ? {opnd.src2[31:1], 1'b0} :
        issue.e1_pkt.branch_target[SIDE];
    assign ctl.mvc_valid = active && mvc_to;
    assign ctl.mvc_num = ctl_num;
    assign ctl.mvc_data = opnd.src2[31:0];
    assign ctl.rd_num = ctl_num;
  end else begin : g_no_control
    assign ctl.br_valid = 1'b0;
    assign ctl.br_kind = BR_NORMAL;
    assign ctl.br_target = '0;
    assign ctl.mvc_valid = 1'b0;
    assign ctl.mvc_num = '0;
    assign ctl.mvc_data = '0;
    assign ctl.rd_num = '0;
  end

endmodule
