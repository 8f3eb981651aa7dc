// L1 data memory controller

module fdsp_l1d
  import fdsp_l1d_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic da_req,
    output logic da_gnt,
    input logic da_we,
    input logic [31:3] da_addr,
    input logic [7:0] da_be,
    input logic [63:0] da_wdata,
    output logic da_rvalid,
    output logic [63:0] da_rdata,

    input logic db_req,
    output logic db_gnt,
    input logic db_we,
    input logic [31:3] db_addr,
    input logic [7:0] db_be,
    input logic [63:0] db_wdata,
    output logic db_rvalid,
    output logic [63:0] db_rdata,

    output logic l1d_stall,

    output logic sm_req_valid,
    input logic sm_req_ready,
    output logic [1:0] sm_req_kind,
    output logic [31:3] sm_req_addr,
    output logic sm_req_last,
    output logic [127:0] sm_req_wdata,
    output logic [15:0] sm_req_wstrb,

    input logic sm_rsp_valid,
    output logic sm_rsp_ready,
    input logic [127:0] sm_rsp_data,
    input logic sm_rsp_last,
    input logic sm_rsp_err,

    output logic l1d_fault
);

  localparam int unsigned SEQ_BITS = 4;

  fdsp_l1d_cfg_if cfg ();
  fdsp_l1d_seq_if seq ();
  fdsp_l1d_line_if line ();
  fdsp_l1d_tag_seq_if tag_seq ();
  fdsp_l1d_bank_if bank ();
  fdsp_l1d_sched_if #(.SEQ_BITS(SEQ_BITS)) sched_a ();
  fdsp_l1d_sched_if #(.SEQ_BITS(SEQ_BITS)) sched_b ();
  fdsp_l1d_tag_port_if #(.SEQ_BITS(SEQ_BITS)) tag_a ();
  fdsp_l1d_tag_port_if #(.SEQ_BITS(SEQ_BITS)) tag_b ();
  fdsp_l1d_mpu_if mpu_a ();
  fdsp_l1d_mpu_if mpu_b ();
  fdsp_l1d_reg_if reg_a ();
  fdsp_l1d_reg_if reg_b ();
  fdsp_l1d_fault_if fault_a ();
  fdsp_l1d_fault_if fault_b ();
  fdsp_l1d_fault_if fault_bus ();

  // Data ports
  fdsp_l1d_port #(
      .PORT_ID (1'b0),
      .SEQ_BITS(SEQ_BITS)
  ) u_port_a (
      .clk(clk),
      .rst_n(rst_n),
      .req(da_req),
      .gnt(da_gnt),
      .we(da_we),
      .addr(da_addr),
      .be(da_be),
      .wdata(da_wdata),
      .rvalid(da_rvalid),
      .rdata(da_rdata),
      .cfg(cfg),
      .sched(sched_a),
      .bank(bank),
      .tag(tag_a),
      .mpu(mpu_a),
      .regs(reg_a),
      .fault(fault_a)
  );

  fdsp_l1d_port #(
      .PORT_ID (1'b1),
      .SEQ_BITS(SEQ_BITS)
  ) u_port_b (
      .clk(clk),
      .rst_n(rst_n),
      .req(db_req),
      .gnt(db_gnt),
      .we(db_we),
      .addr(db_addr),
      .be(db_be),
      .wdata(db_wdata),
      .rvalid(db_rvalid),
      .rdata(db_rdata),
      .cfg(cfg),
      .sched(sched_b),
      .bank(bank),
      .tag(tag_b),
      .mpu(mpu_b),
      .regs(reg_b),
      .fault(fault_b)
  );

  // Bank scheduling and blocking operations
  fdsp_l1d_bank_arb #(
      .SEQ_BITS(SEQ_BITS)
  ) u_bank_arb (
      .clk(clk),
      .rst_n(rst_n),
      .sched_a(sched_a),
      .sched_b(sched_b),
      .bank(bank),
      .seq(seq),
      .cfg(cfg),
      .stall(l1d_stall)
  );

  // RAMs and line state
  fdsp_l1d_data u_data (
      .clk (clk),
      .bank(bank),
      .line(line)
  );

  fdsp_l1d_tags #(
      .SEQ_BITS(SEQ_BITS)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .port_a(tag_a),
      .port_b(tag_b),
      .seq(tag_seq)
  );

  // Misses, write buffer and shared-memory port
  fdsp_l1d_miss u_miss (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .seq(seq),
      .line(line),
      .tag(tag_seq),
      .fault(fault_bus),
      .sm_req_valid(sm_req_valid),
      .sm_req_ready(sm_req_ready),
      .sm_req_kind(sm_req_kind),
      .sm_req_addr(sm_req_addr),
      .sm_req_last(sm_req_last),
      .sm_req_wdata(sm_req_wdata),
      .sm_req_wstrb(sm_req_wstrb),
      .sm_rsp_valid(sm_rsp_valid),
      .sm_rsp_ready(sm_rsp_ready),
      .sm_rsp_data(sm_rsp_data),
      .sm_rsp_last(sm_rsp_last),
      .sm_rsp_err(sm_rsp_err)
  );

  // Registers and protection
  fdsp_l1d_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .reg_a(reg_a),
      .reg_b(reg_b),
      .fault_a(fault_a),
      .fault_b(fault_b),
      .fault_bus(fault_bus),
      .l1d_fault(l1d_fault)
  );

  fdsp_l1d_mpu u_mpu_a (
      .cfg  (cfg),
      .check(mpu_a)
  );

  fdsp_l1d_mpu u_mpu_b (
      .cfg  (cfg),
      .check(mpu_b)
  );

endmodule
