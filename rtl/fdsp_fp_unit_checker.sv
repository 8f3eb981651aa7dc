// Binary32 pipe checker

module fdsp_fp_unit_checker
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic e1_valid,
    input logic uop_valid,
    input logic [7:0] op,
    input logic pred,
    input logic kill,
    input logic res_valid,
    input logic [4:0] res_reg,
    input width_e res_width,
    input logic [127:0] res_data,
    input logic [3:0] fp_flags
);

  // Count issue cycles since each committed uop
  logic committed;
  logic [LAT_FP-1:0] in_flight;

  assign committed = !stall && e1_valid && uop_valid && pred && !kill && ls_is_fp_op(op);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (!stall) begin
      in_flight <= {in_flight[LAT_FP-2:0], committed};
    end
  end

  // Result register
  valid_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid == in_flight[LAT_FP-1]);

  holds_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall |=> $stable(
      res_valid
  ) && $stable(
      res_reg
  ) && $stable(
      res_width
  ) && $stable(
      res_data
  ));

  single_or_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_width == W32 || res_width == W64 && res_reg[0] == 1'b0);

  upper_bits_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_data[127:64] == '0 && (res_width != W32 || res_data[63:32] == '0));

  // Flag events only beside a result, and held with it
  flags_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) fp_flags != '0 |-> res_valid);

  flags_hold_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall |=> $stable(fp_flags));

endmodule

bind fdsp_fp_unit fdsp_fp_unit_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .e1_valid(issue.e1_pkt.valid),
    .uop_valid(issue.e1_pkt.uop[SLOT].valid),
    .op(issue.e1_pkt.uop[SLOT].instr[F_OP_LO+:8]),
    .pred(issue.e1_pred[SLOT]),
    .kill(issue.e1_kill),
    .res_valid(wp_fp.res.valid),
    .res_reg(wp_fp.res.reg_num),
    .res_width(wp_fp.res.width),
    .res_data(wp_fp.res.data),
    .fp_flags(fp_flags)
);
