// .L/.S unit checker

module fdsp_ls_unit_checker
  import fdsp_pkg::*;
#(
    parameter logic IS_S = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic commit,
    input logic kill,
    input logic wr_en,
    input logic res_valid,
    input logic [4:0] res_reg,
    input width_e res_width,
    input logic [127:0] res_data,
    input logic sat_event,
    input logic br_valid,
    input logic mvc_valid,
    input logic [31:0] br_target,
    input logic [4:0] mvc_num,
    input logic [31:0] mvc_data,
    input logic [4:0] rd_num
);

  // Result register
  valid_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> $past(
      commit && wr_en || stall && res_valid
  ));

  commit_gives_result :
  assert property (@(posedge clk) disable iff (!rst_n) commit && wr_en |=> res_valid);

  one_unstalled_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !stall && !(commit && wr_en) |=> !res_valid);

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

  pair_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_width == W64 |-> res_reg[0] == 1'b0);

  no_quad_result :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_width != W128);

  upper_bits_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_data[127:64] == '0 && (res_width != W32 || res_data[63:32] == '0));

  sat_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) sat_event |-> $past(
      commit || stall && sat_event
  ));

  sat_holds_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall |=> $stable(sat_event));

  // Control outputs
  no_control_on_l :
  assert property (@(posedge clk)
      IS_S || !br_valid && !mvc_valid && br_target == '0 && mvc_num == '0 && mvc_data == '0 &&
      rd_num == '0);

  branch_target_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) br_valid |-> br_target[0] == 1'b0);

  // An undefined MVC still reaches E1, where its packet is annulled
  mvc_writable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mvc_valid && !kill |-> ctl_reg_writable(mvc_num));

  one_control_action :
  assert property (@(posedge clk) disable iff (!rst_n) !(br_valid && mvc_valid));

endmodule

bind fdsp_ls_unit fdsp_ls_unit_checker #(
    .IS_S(IS_S)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(issue.stall),
    .commit(commit),
    .kill(issue.e1_kill),
    .wr_en(write_en),
    .res_valid(wp_int.res.valid),
    .res_reg(wp_int.res.reg_num),
    .res_width(wp_int.res.width),
    .res_data(wp_int.res.data),
    .sat_event(sat_event),
    .br_valid(ctl.br_valid),
    .mvc_valid(ctl.mvc_valid),
    .br_target(ctl.br_target),
    .mvc_num(ctl.mvc_num),
    .mvc_data(ctl.mvc_data),
    .rd_num(ctl.rd_num)
);
