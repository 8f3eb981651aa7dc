// .D unit and load/store queue harness

module fdsp_ldst_formal
  import fdsp_pkg::*;
#(
    parameter slot_e SLOT = SLOT_D1
) (
    input logic clk,
    input logic rst_n,
    input logic other_stall,
    input packet_t dc_pkt,
    input packet_t e1_pkt,
    input logic [PACKET_UNITS-1:0] e1_pred,
    input logic e1_kill,
    input logic [127:0] src1,
    input logic [127:0] src2,
    input logic [63:0] src3,
    input logic [XLEN-1:0] amr,
    input logic gnt,
    input logic rvalid,
    input logic [63:0] rdata
);

  localparam int unsigned OUTSTANDING_W = 4;

  fdsp_issue_if issue ();
  fdsp_opnd_if opnd ();
  fdsp_wport_if wp_d ();
  fdsp_wport_if wp_ld ();
  fdsp_lsq_if lsq ();
  fdsp_dmem_if mem ();
  dec_t [PACKET_UNITS-1:0] e1_dec;
  logic stall;
  logic stall_req;
  logic active;
  logic d_write;
  logic [4:0] d_reg;
  logic load_write;
  logic [OUTSTANDING_W-1:0] outstanding;

  // Stall whenever the queue asks, and at any other time
  assign stall = stall_req || other_stall;

  // Drive the free packets, their decode and the operands
  fdsp_formal_issue u_issue (.*);

  assign mem.gnt = gnt;
  assign mem.rvalid = rvalid;
  assign mem.rdata = rdata;

  fdsp_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fdsp_d_unit #(
      .SLOT(SLOT)
  ) u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .amr  (amr),
      .issue(issue.unit),
      .opnd (opnd.unit),
      .wp_d (wp_d.src),
      .lsq  (lsq.d)
  );

  fdsp_lsq u_lsq (
      .clk(clk),
      .rst_n(rst_n),
      .stall(stall),
      .lsq(lsq.lsq),
      .mem(mem.master),
      .wp_ld(wp_ld.src),
      .stall_req(stall_req)
  );

  // Answer only loads that were granted, in any later cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(mem.req && gnt && !mem.we) -
          OUTSTANDING_W'(rvalid);
    end
  end

  answers_granted_loads :
  assume property (@(posedge clk) !rvalid || rst_n && outstanding != '0);

  // Expected writes of the committed instruction
  assign active = e1_pkt.valid && e1_pkt.uop[SLOT].valid && e1_pred[SLOT] && !e1_kill;
  assign d_write = active && (e1_dec[SLOT].mem ? e1_dec[SLOT].wr_base.en :
      e1_dec[SLOT].wr.en);
  assign d_reg = e1_dec[SLOT].mem ? e1_dec[SLOT].wr_base.reg_num :
      e1_dec[SLOT].wr.reg_num;
  assign load_write = active && e1_dec[SLOT].mem && !e1_dec[SLOT].store;

  fdsp_latency_checker #(
      .LATENCY(LAT_INT)
  ) u_d_latency (
      .clk(clk),
      .rst_n(rst_n),
      .stall(stall),
      .issue_write(d_write),
      .issue_reg(d_reg),
      .res_valid(wp_d.res.valid),
      .res_reg(wp_d.res.reg_num)
  );

  fdsp_latency_checker #(
      .LATENCY(LAT_LOAD)
  ) u_load_latency (
      .clk(clk),
      .rst_n(rst_n),
      .stall(stall),
      .issue_write(load_write),
      .issue_reg(e1_dec[SLOT].wr.reg_num),
      .res_valid(wp_ld.res.valid),
      .res_reg(wp_ld.res.reg_num)
  );

  fdsp_commit_checker u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .stall(stall),
      .kill(e1_kill),
      .e1_valid(e1_pkt.valid),
      .uop_valid(e1_pkt.uop[SLOT].valid),
      .pred(e1_pred[SLOT]),
      .mem(e1_dec[SLOT].mem),
      .access_valid(lsq.valid)
  );

  fdsp_access_checker u_access (
      .clk(clk),
      .rst_n(rst_n),
      .stall(stall),
      .access_valid(lsq.valid),
      .access_store(lsq.store),
      .access_type(lsq.mem_type),
      .access_addr(lsq.addr),
      .access_block_mask(lsq.block_mask),
      .req(mem.req),
      .gnt(gnt),
      .we(mem.we),
      .addr(mem.addr)
  );

endmodule
