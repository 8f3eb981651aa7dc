// Front-end harness: fetch, expansion and dispatch on a free program memory

module fdsp_fe_formal
  import fdsp_pkg::*;
#(
    parameter int unsigned PROGRAM_BITS = 1
) (
    input logic clk,
    input logic rst_n,

    // Program memory, the same in every cycle
    input logic [31:9] boot_addr,
    input logic [2**PROGRAM_BITS-1:0][FETCH_BITS-1:0] program_data,
    input logic pf_req_ready,
    input logic rsp_offer,

    // Pipeline control
    input logic stall_free,
    input logic entry_free,
    input logic hold_free,
    input logic [31:0] vector_addr,
    input logic branch_free,
    input logic [31:0] branch_target,
    input logic restore_free,
    input logic [BQ_DEPTH:1] restore_valid,
    input logic [BQ_DEPTH:1][31:0] restore_target
);

  localparam int unsigned TAKE = 1;
  localparam int unsigned PUSH = 4;
  localparam int unsigned OUT_W = 4;
  localparam int unsigned FIFO = 8;

  // Free bits of a word: p-bit, unit, op bits 2:0 and the NOP count; word 7 also the header
  localparam logic [31:0] WORD_FREE = 32'h0000_607D;
  localparam logic [31:0] LAST_FREE = 32'h8FFF_FFFD;

  fdsp_fbuf_if fbuf ();
  fdsp_fe_if fe ();
  fdsp_issue_if issue ();
  fdsp_dpctl_if dpctl ();

  logic started_q;
  logic [31:9] boot_addr_q;
  logic [2**PROGRAM_BITS-1:0][FETCH_BITS-1:0] program_q;

  logic pf_req_valid;
  logic [31:5] pf_req_addr;
  logic pf_rsp_valid;
  logic pf_rsp_ready;
  logic [FETCH_BITS-1:0] pf_rsp_data;
  logic req_fire;
  logic rsp_fire;
  logic [FIFO-1:0][PROGRAM_BITS-1:0] out_line;
  logic [2:0] out_rd;
  logic [2:0] out_wr;
  logic [OUT_W-1:0] out_count;
  logic rsp_held_q;
  logic req_waiting_q;
  logic [31:5] req_addr_q;

  logic stall;
  logic flush;
  logic drain_q;
  logic redirect_q;
  logic [31:0] redirect_addr_q;
  logic e1_branch_q;
  logic [31:0] e1_target_q;
  logic [BQ_DEPTH:1] bq_valid_q;
  logic [BQ_DEPTH:1][31:0] bq_target_q;

  logic [2**PROGRAM_BITS-1:0][FETCH_BITS-1:0] memory;
  logic [31:5] look_addr;
  logic [PROGRAM_BITS-1:0] look_line;
  logic [1:0][FETCH_BITS-1:0] look_data;

  fdsp_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Hold the strap and the program constant
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    boot_addr_q <= boot_addr;
    program_q <= program_data;
  end

  constant_program :
  assume property (@(posedge clk) !started_q || boot_addr == boot_addr_q && program_data == program_q);

  fdsp_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .boot_addr(boot_addr),
      .pf_req_valid(pf_req_valid),
      .pf_req_ready(pf_req_ready),
      .pf_req_addr(pf_req_addr),
      .pf_rsp_valid(pf_rsp_valid),
      .pf_rsp_ready(pf_rsp_ready),
      .pf_rsp_data(pf_rsp_data),
      .fbuf(fbuf.fetch)
  );

  fdsp_expand u_expand (
      .clk(clk),
      .rst_n(rst_n),
      .fbuf(fbuf.px),
      .fe(fe.fe)
  );

  fdsp_dispatch u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .fe(fe.dp),
      .issue(issue.dp),
      .dpctl(dpctl.dp)
  );

  // Keep the words to the fields that steer the front end
  always_comb begin
    for (int p = 0; p < 2 ** PROGRAM_BITS; p++) begin
      for (int w = 0; w < FETCH_WORDS - 1; w++) begin
        memory[p][w*32+:32] = program_data[p][w*32+:32] & WORD_FREE;
      end
      memory[p][7*32+:32] = program_data[p][7*32+:32] & LAST_FREE;
      memory[p][7*32+29+:2] = {2{program_data[p][7*32+31]}};
    end
  end

  // Answer requests in order after free wait states
  // The memory repeats every 2**PROGRAM_BITS fetch packets, so it stays a fixed function of the
  // address while the proof carries few free bits.
  assign req_fire = pf_req_valid && pf_req_ready;
  assign rsp_fire = pf_rsp_valid && pf_rsp_ready;
  assign pf_rsp_valid = out_count != '0 && (rsp_held_q || rsp_offer);
  assign pf_rsp_data = memory[out_line[out_rd]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_rd <= '0;
      out_wr <= '0;
      out_count <= '0;
      rsp_held_q <= 1'b0;
    end else begin
      if (req_fire) out_wr <= out_wr + 1'b1;
      if (rsp_fire) out_rd <= out_rd + 1'b1;
      out_count <= out_count + OUT_W'(req_fire) - OUT_W'(rsp_fire);
      rsp_held_q <= pf_rsp_valid && !pf_rsp_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) out_line[out_wr] <= pf_req_addr[5+:PROGRAM_BITS];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_waiting_q <= 1'b0;
    end else begin
      req_waiting_q <= pf_req_valid && !pf_req_ready;
    end
    req_addr_q <= pf_req_addr;
  end

  // Stall on starvation outside the drain, and at any other time
  assign stall = stall_free || (dpctl.starved && !drain_q);
  assign flush = entry_free && !stall;
  assign issue.stall = stall;

  // Drain after reset and after an entry, then redirect to the vector
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_q <= 1'b1;
      redirect_q <= 1'b0;
    end else begin
      redirect_q <= flush;
      if (flush) begin
        drain_q <= 1'b1;
        redirect_addr_q <= vector_addr;
      end else if (!stall && dpctl.built) begin
        drain_q <= 1'b0;
      end
    end
  end

  assign dpctl.hold = drain_q && (redirect_q || hold_free);
  assign dpctl.flush = flush;
  assign dpctl.redirect = redirect_q;
  assign dpctl.redirect_addr = redirect_addr_q;

  // Present a taken branch in E1 outside the drain; it pushes its target on the next issue cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e1_branch_q <= 1'b0;
    end else if (!stall) begin
      e1_branch_q <= branch_free && !flush && !drain_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) e1_target_q <= branch_target;
  end

  // Age the branch queue on issue cycles; a return restores a saved queue as DP builds its target
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bq_valid_q <= '0;
    end else if (!stall) begin
      if (flush) begin
        bq_valid_q <= '0;
      end else if (bq_valid_q[TAKE] && fe.take && restore_free) begin
        bq_valid_q <= restore_valid;
        bq_target_q <= restore_target;
      end else begin
        for (int i = 1; i < BQ_DEPTH; i++) begin
          bq_valid_q[i]  <= bq_valid_q[i+1];
          bq_target_q[i] <= bq_target_q[i+1];
        end
        bq_valid_q[BQ_DEPTH] <= 1'b0;
        if (e1_branch_q) begin
          bq_valid_q[PUSH]  <= 1'b1;
          bq_target_q[PUSH] <= e1_target_q;
        end
      end
    end
  end

  // Request the oldest pending target
  always_comb begin
    dpctl.req_valid = e1_branch_q;
    dpctl.req_addr  = e1_target_q;
    dpctl.req_left  = 3'(PUSH);
    for (int i = PUSH; i >= TAKE; i--) begin
      if (bq_valid_q[i]) begin
        dpctl.req_valid = 1'b1;
        dpctl.req_addr  = bq_target_q[i];
        dpctl.req_left  = 3'(i - TAKE);
      end
    end
  end

  assign dpctl.tgt_due = bq_valid_q[TAKE];

  // Show the checker the program at its position
  assign look_line = look_addr[5+:PROGRAM_BITS];
  assign look_data[0] = memory[look_line];
  assign look_data[1] = memory[look_line+1'b1];

  // Fetch protocol
`ifdef FORMAL
  holds_request :
  assert property (@(posedge clk) !rst_n || !req_waiting_q || pf_req_valid && pf_req_addr == req_addr_q);

  fills_no_more_than_buffer :
  assert property (@(posedge clk) !rst_n || out_count <= OUT_W'(FIFO));
`endif

  fdsp_fe_order_checker #(
      .CHECK_UNITS(1'b0)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .boot_addr(boot_addr),
      .stall(stall),
      .flush(flush),
      .redirect(dpctl.redirect),
      .redirect_addr(dpctl.redirect_addr),
      .tgt_due(dpctl.tgt_due),
      .tgt_addr(dpctl.req_addr),
      .take(fe.take),
      .dc_pkt(issue.dc_pkt),
      .look_addr(look_addr),
      .look_data(look_data),
      .look_known(2'b11)
  );

endmodule
