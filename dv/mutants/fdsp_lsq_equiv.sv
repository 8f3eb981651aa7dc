// Load/store queue with flat ports

module fdsp_lsq_equiv
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    output logic stall_req,

    input logic valid,
    input logic store,
    input mem_type_e mem_type,
    input logic [31:0] addr,
    input logic [31:3] block_mask,
    input logic [63:0] wdata,
    input logic [4:0] dst,

    output logic mem_req,
    input logic mem_gnt,
    output logic mem_we,
    output logic [31:3] mem_addr,
    output logic [7:0] mem_be,
    output logic [63:0] mem_wdata,
    input logic mem_rvalid,
    input logic [63:0] mem_rdata,

    output wres_t result
);

  fdsp_lsq_if lsq ();
  fdsp_dmem_if mem ();
  fdsp_wport_if wp_ld ();

  fdsp_lsq u_lsq (
      .clk(clk),
      .rst_n(rst_n),
      .stall(stall),
      .lsq(lsq.lsq),
      .mem(mem.master),
      .wp_ld(wp_ld.src),
      .stall_req(stall_req)
  );

  // .D unit side
  assign lsq.valid = valid;
  assign lsq.store = store;
  assign lsq.mem_type = mem_type;
  assign lsq.addr = addr;
  assign lsq.block_mask = block_mask;
  assign lsq.wdata = wdata;
  assign lsq.dst = dst;

  // Data port
  assign mem_req = mem.req;
  assign mem.gnt = mem_gnt;
  assign mem_we = mem.we;
  assign mem_addr = mem.addr;
  assign mem_be = mem.be;
  assign mem_wdata = mem.wdata;
  assign mem.rvalid = mem_rvalid;
  assign mem.rdata = mem_rdata;

  // Load write port
  assign result = wp_ld.res;

endmodule
