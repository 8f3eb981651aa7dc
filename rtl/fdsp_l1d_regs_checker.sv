// Register and fault record checker

module fdsp_l1d_regs_checker
  import fdsp_l1d_pkg::*;
#(
    parameter int unsigned RECORD_BITS = 4 + 1 + 1 + 29 + 4
) (
    input logic clk,
    input logic rst_n,

    // Register accesses, A in bit 0
    input logic [PORTS-1:0] reg_valid,
    input logic [PORTS-1:0] reg_we,
    input logic [PORTS-1:0][11:3] reg_offset,
    input logic [PORTS-1:0][7:0] reg_be,

    // Reported faults
    input logic fault_bus,
    input logic [PORTS-1:0] fault_port,

    // Size switch
    input logic size_write,
    input logic [2:0] size_code,

    // Record and fault line
    input logic record_valid,
    input logic record_overflow,
    input logic [RECORD_BITS-1:0] record_fields,
    input logic l1d_fault
);

  logic [PORTS-1:0] clear_by;
  logic [PORTS-1:0] undefined_by;
  logic clear;
  logic any_fault;
  logic fault_held;
  logic fault_expected;

  // Decode clears and undefined registers from the accesses
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      clear_by[p] = reg_valid[p] && reg_we[p] && reg_offset[p] == REG_FAULT_CLEAR[11:3] &&
          (REG_FAULT_CLEAR[2] ? reg_be[p][7:4] : reg_be[p][3:0]) != '0;
      undefined_by[p] = reg_valid[p] && reg_offset[p] >= REG_DEFINED_END[11:3] && reg_be[p] != '0;
    end
  end

  assign clear = clear_by != '0;
  assign any_fault = fault_bus || fault_port != '0 || undefined_by != '0;

  // Follow whether a fault is held since the last clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_held <= 1'b0;
      fault_expected <= 1'b0;
    end else begin
      fault_held <= (fault_held && !clear) || any_fault;
      fault_expected <= !clear && (fault_held || any_fault);
    end
  end

  // Fault line
  fault_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !l1d_fault);

  fault_low_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !l1d_fault);

  fault_line_follows_record :
  assert property (@(posedge clk) disable iff (!rst_n) l1d_fault == fault_expected);

  record_matches_line :
  assert property (@(posedge clk) disable iff (!rst_n) l1d_fault |-> record_valid);

  // Record contents
  overflow_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) record_overflow |-> record_valid);

  record_kept_until_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !clear |=> record_valid && $stable(
      record_fields
  ));

  second_fault_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !clear && any_fault |=> record_overflow);

  // Cache size
  size_only_by_size_write :
  assert property (@(posedge clk) disable iff (!rst_n) !size_write |=> $stable(size_code));

  size_code_legal :
  assert property (@(posedge clk) disable iff (!rst_n) size_code <= SIZE_32K);

endmodule

bind fdsp_l1d_regs fdsp_l1d_regs_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .reg_valid({reg_b.valid, reg_a.valid}),
    .reg_we({reg_b.we, reg_a.we}),
    .reg_offset({reg_b.offset, reg_a.offset}),
    .reg_be({reg_b.be, reg_a.be}),
    .fault_bus(fault_bus.valid),
    .fault_port({fault_b.valid, fault_a.valid}),
    .size_write(cfg.size_write),
    .size_code(cfg.size_code),
    .record_valid(record.valid),
    .record_overflow(overflow),
    .record_fields({record.cause, record.port, record.store, record.addr, record.region}),
    .l1d_fault(l1d_fault)
);
