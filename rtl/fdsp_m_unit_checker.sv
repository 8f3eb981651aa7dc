// .M unit checker

module fdsp_m_unit_checker
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic pkt_valid,
    input logic uop_valid,
    input logic [7:0] op,
    input logic write_en,
    input logic [4:0] write_reg,
    input width_e write_width,
    input logic pred,
    input logic kill,
    input logic res_valid,
    input logic [4:0] res_reg,
    input width_e res_width,
    input logic [127:0] res_data,
    input logic acc_req,
    input logic [4:0] acc_reg,
    input logic sat_event,
    input logic [FP_FLAGS_W-1:0] fp_flags
);

  localparam int unsigned DEPTH = LAT_MUL;

  logic commit;
  logic [DEPTH-1:0] issued;
  logic [1:0] accumulating;
  logic [2:0] binary32;
  logic [DEPTH-1:0][4:0] dst;
  logic [DEPTH-1:0] dst_wide;

  // Count committed uops in unstalled cycles only
  assign commit = !stall && pkt_valid && uop_valid && pred && !kill && write_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else if (!stall) begin
      issued <= {issued[DEPTH-2:0], commit};
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      accumulating <= {accumulating[0], m_accumulates(op)};
      binary32 <= {binary32[1:0], m_is_fp(op)};
      dst <= {dst[DEPTH-2:0], write_reg};
      dst_wide <= {dst_wide[DEPTH-2:0], write_width == W128};
    end
  end

  // Result register
  result_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid == issued[DEPTH-1]);

  result_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_reg == dst[DEPTH-1] && res_width == (dst_wide[DEPTH-1] ? W128 : W64));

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

  aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_reg[1:0] == 2'b00 || res_width == W64 && res_reg[0] == 1'b0);

  pair_upper_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_width == W64 |-> res_data[127:64] == '0);

  // Accumulator read in E3
  acc_only_accumulating :
  assert property (@(posedge clk) disable iff (!rst_n) acc_req == (issued[1] && accumulating[1]));

  acc_destination :
  assert property (@(posedge clk) disable iff (!rst_n) acc_req |-> acc_reg == dst[1]);

  // Saturation flag with the result edge
  sat_in_e4 :
  assert property (@(posedge clk) disable iff (!rst_n) sat_event |-> !stall && issued[2]);

  // Binary32 flags with the result edge, {inexact, underflow, overflow, invalid}
  flags_in_e4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_flags != '0 |-> !stall && issued[2] && binary32[2]);

  flags_imply_inexact :
  assert property (@(posedge clk) disable iff (!rst_n) fp_flags[1] || fp_flags[2] |-> fp_flags[3]);

  invalid_gives_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_flags[0] |=> res_data[31:0] == 32'h7FC0_0000 || res_data[63:32] == 32'h7FC0_0000 ||
          res_data[95:64] == 32'h7FC0_0000 || res_data[127:96] == 32'h7FC0_0000);

endmodule

bind fdsp_m_unit fdsp_m_unit_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .pkt_valid(issue.e1_pkt.valid),
    .uop_valid(issue.e1_pkt.uop[SLOT].valid),
    .op(issue.e1_pkt.uop[SLOT].instr[F_OP_LO+:8]),
    .write_en(issue.e1_dec[SLOT].wr.en),
    .write_reg(issue.e1_dec[SLOT].wr.reg_num),
    .write_width(issue.e1_dec[SLOT].wr.width),
    .pred(issue.e1_pred[SLOT]),
    .kill(issue.e1_kill),
    .res_valid(wp_m.res.valid),
    .res_reg(wp_m.res.reg_num),
    .res_width(wp_m.res.width),
    .res_data(wp_m.res.data),
    .acc_req(acc.req),
    .acc_reg(acc.reg_num),
    .sat_event(sat_event),
    .fp_flags(fp_flags)
);
