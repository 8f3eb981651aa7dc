// Controller registers with flat ports

module fdsp_l1d_regs_equiv
  import fdsp_l1d_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [2:0] size_code,
    output logic [ATTR_REGIONS-1:0] attr,
    output region_t [MPU_REGIONS-1:0] regions,
    output logic default_read,
    output logic default_write,
    output logic [31:0] maint_addr,
    output logic [MAINT_COUNT_BITS-1:0] maint_count,
    input logic size_write,
    input logic [2:0] size_write_code,

    input logic [PORTS-1:0] reg_valid,
    input logic [PORTS-1:0] reg_we,
    input logic [PORTS-1:0][11:3] reg_offset,
    input logic [PORTS-1:0][7:0] reg_be,
    input logic [PORTS-1:0][63:0] reg_wdata,
    output logic [PORTS-1:0][63:0] reg_rdata,

    input logic [2:0] fault_valid,
    input cause_e [2:0] fault_cause,
    input logic [2:0] fault_port,
    input logic [2:0] fault_store,
    input logic [2:0][31:3] fault_addr,
    input logic [2:0][3:0] fault_region,

    output logic l1d_fault
);

  fdsp_l1d_cfg_if cfg ();
  fdsp_l1d_reg_if reg_a ();
  fdsp_l1d_reg_if reg_b ();
  fdsp_l1d_fault_if fault_a ();
  fdsp_l1d_fault_if fault_b ();
  fdsp_l1d_fault_if fault_bus ();

  fdsp_l1d_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.regs),
      .reg_a(reg_a.regs),
      .reg_b(reg_b.regs),
      .fault_a(fault_a.record),
      .fault_b(fault_b.record),
      .fault_bus(fault_bus.record),
      .l1d_fault(l1d_fault)
  );

  // Configuration
  assign size_code = cfg.size_code;
  assign attr = cfg.attr;
  assign regions = cfg.regions;
  assign default_read = cfg.default_read;
  assign default_write = cfg.default_write;
  assign maint_addr = cfg.maint_addr;
  assign maint_count = cfg.maint_count;
  assign cfg.size_write = size_write;
  assign cfg.size_write_code = size_write_code;

  // Register accesses
  assign reg_a.valid = reg_valid[PORT_A];
  assign reg_a.we = reg_we[PORT_A];
  assign reg_a.offset = reg_offset[PORT_A];
  assign reg_a.be = reg_be[PORT_A];
  assign reg_a.wdata = reg_wdata[PORT_A];
  assign reg_rdata[PORT_A] = reg_a.rdata;
  assign reg_b.valid = reg_valid[PORT_B];
  assign reg_b.we = reg_we[PORT_B];
  assign reg_b.offset = reg_offset[PORT_B];
  assign reg_b.be = reg_be[PORT_B];
  assign reg_b.wdata = reg_wdata[PORT_B];
  assign reg_rdata[PORT_B] = reg_b.rdata;

  // Fault reports: port A, port B, bus
  assign fault_a.valid = fault_valid[0];
  assign fault_a.cause = fault_cause[0];
  assign fault_a.port = fault_port[0];
  assign fault_a.store = fault_store[0];
  assign fault_a.addr = fault_addr[0];
  assign fault_a.region = fault_region[0];
  assign fault_b.valid = fault_valid[1];
  assign fault_b.cause = fault_cause[1];
  assign fault_b.port = fault_port[1];
  assign fault_b.store = fault_store[1];
  assign fault_b.addr = fault_addr[1];
  assign fault_b.region = fault_region[1];
  assign fault_bus.valid = fault_valid[2];
  assign fault_bus.cause = fault_cause[2];
  assign fault_bus.port = fault_port[2];
  assign fault_bus.store = fault_store[2];
  assign fault_bus.addr = fault_addr[2];
  assign fault_bus.region = fault_region[2];

endmodule
