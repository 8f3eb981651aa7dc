// Branch and control-register port of a .S unit in E1

module fdsp_formal_s_port
  import fdsp_pkg::*;
#(
    parameter slot_e SLOT = SLOT_S1
) (
    input packet_t e1_pkt,
    input dec_t e1_dec,
    input logic [PACKET_UNITS-1:0] e1_pred,
    input logic [31:0] br_target,
    input logic [31:0] mvc_data,
    input logic [4:0] rd_num,
    fdsp_ctl_if.sunit ctl
);

  logic active;
  branch_e branch;

  assign active = e1_pkt.valid && e1_pkt.uop[SLOT].valid && e1_pred[SLOT];
  assign branch = e1_dec.branch;

  assign ctl.br_valid = active && branch != BRK_NONE;
  assign ctl.br_kind = (branch == BRK_IRP) ? BR_IRP : (branch == BRK_NRP) ? BR_NRP : BR_NORMAL;
  assign ctl.br_target = br_target;
  assign ctl.mvc_valid = active && e1_dec.mvc_to;
  assign ctl.mvc_num = e1_dec.ctl_num;
  assign ctl.mvc_data = mvc_data;
  assign ctl.rd_num = rd_num;

endmodule
