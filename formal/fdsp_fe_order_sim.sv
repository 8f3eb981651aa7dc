// Front-end order checker on the cluster's program port

module fdsp_fe_order_sim
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [31:9] boot_addr,
    input logic pf_req_valid,
    input logic pf_req_ready,
    input logic [31:5] pf_req_addr,
    input logic pf_rsp_valid,
    input logic pf_rsp_ready,
    input logic [FETCH_BITS-1:0] pf_rsp_data,
    input logic stall,
    input logic flush,
    input logic redirect,
    input logic [31:0] redirect_addr,
    input logic tgt_due,
    input logic [31:0] tgt_addr,
    input logic take,
    input packet_t dc_pkt
);

  logic [31:5] pending[$];
  logic [FETCH_BITS-1:0] program_seen[logic [31:5]];
  logic [31:5] look_addr;
  logic [1:0][FETCH_BITS-1:0] look_data;
  logic [1:0] look_known;

  // Record the program as the port returns it, in request order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (pf_rsp_valid && pf_rsp_ready && pending.size() != 0) begin
        program_seen[pending[0]] = pf_rsp_data;
        void'(pending.pop_front());
      end
      if (pf_req_valid && pf_req_ready) pending.push_back(pf_req_addr);
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [31:5] addr;
      addr = look_addr + 27'(p);
      look_known[p] = program_seen.exists(addr);
      look_data[p] = look_known[p] ? program_seen[addr] : '0;
    end
  end

  fdsp_fe_order_checker u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .boot_addr(boot_addr),
      .stall(stall),
      .flush(flush),
      .redirect(redirect),
      .redirect_addr(redirect_addr),
      .tgt_due(tgt_due),
      .tgt_addr(tgt_addr),
      .take(take),
      .dc_pkt(dc_pkt),
      .look_addr(look_addr),
      .look_data(look_data),
      .look_known(look_known)
  );

endmodule
