// Controller harness

module fdsp_l1d_formal
  import fdsp_l1d_pkg::*;
#(
    parameter int unsigned BOUND = 7,
    parameter bit CHECK_USERS = 1'b1,
    parameter bit CHECK_ONCE = 1'b1,
    parameter bit CHECK_ORDER = 1'b1,
    parameter bit CHECK_AGE = 1'b1,
    parameter bit CHECK_BOUND = 1'b1,
    parameter bit COVER = 1'b0,
    parameter bit COVER_EXTERNAL = 1'b0,
    parameter bit EXTERNAL_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Data ports, A in index 0
    input logic [PORTS-1:0] req,
    input logic [PORTS-1:0] we,
    input logic [PORTS-1:0][2:0] place,
    input logic [PORTS-1:0][7:0] be,
    input logic [PORTS-1:0][15:0] value,
    input logic [PORTS-1:0] mark,

    // Tracked access and watched doubleword
    input logic track,
    input logic track_port,
    input logic [2:0] watch_place,

    // Shared-memory side
    input logic sm_req_ready,
    input logic sm_rsp_valid,
    input logic [31:0] sm_rsp_value,
    input logic sm_rsp_last,
    input logic sm_rsp_err
);

  localparam int unsigned PLACES = 8;
  localparam int unsigned WATCH_PLACES = 6;
  localparam int unsigned QUEUE_DEPTH = 8;

  // Doublewords the ports may address: four of the SRAM part in banks 0, 1 and 4 (two of them
  // in bank 0), two external ones, an attribute register pair and an undefined register
  localparam logic [PLACES-1:0][31:3] PLACE_ADDR = {
    29'(32'h0002_0100 >> 3),
    29'(32'h0002_0020 >> 3),
    29'(32'h0000_0008 >> 3),
    29'(32'h0000_0000 >> 3),
    29'(32'h0001_0040 >> 3),
    29'(32'h0001_0008 >> 3),
    29'(32'h0001_0020 >> 3),
    29'(32'h0001_0000 >> 3)
  };

  logic [PORTS-1:0] gnt;
  logic [PORTS-1:0][63:0] wdata;
  logic [127:0] sm_rsp_data;
  logic [PORTS-1:0][31:3] addr;
  logic [PORTS-1:0] rvalid;
  logic [PORTS-1:0][63:0] rdata;
  logic l1d_stall;
  logic l1d_fault;
  logic [PORTS-1:0] pick;
  logic [31:3] watch_addr;

  logic sm_req_valid;
  logic [1:0] sm_req_kind;
  logic [31:3] sm_req_addr;
  logic sm_req_last;
  logic [127:0] sm_req_wdata;
  logic [15:0] sm_req_wstrb;
  logic sm_rsp_ready;

  logic started;
  logic [PORTS-1:0] req_q;
  logic [PORTS-1:0] gnt_q;
  logic [PORTS-1:0] we_q;
  logic [PORTS-1:0][2:0] place_q;
  logic [PORTS-1:0][7:0] be_q;
  logic [PORTS-1:0][15:0] value_q;
  logic [PORTS-1:0] mark_q;
  logic track_port_q;
  logic [2:0] watch_place_q;

  // Shared-memory responder state
  logic [QUEUE_DEPTH-1:0][1:0] queue_kind;
  logic [QUEUE_DEPTH-1:0] queue_watched;
  logic [2:0] queue_head;
  logic [2:0] queue_tail;
  logic [3:0] queue_count;
  logic [1:0] rsp_beat;
  logic request_done;
  logic response_taken;
  logic response_done;
  logic [63:0] memory_word;
  logic [7:0] memory_known;
  logic [63:0] read_word;
  logic [7:0] read_known;
  logic [63:0] rsp_half;
  logic [63:0] read_mask;

  fdsp_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always_comb begin
    for (int p = 0; p < PORTS; p++) addr[p] = PLACE_ADDR[place[p]];
  end

  // Give every byte two free bits, and the top byte the mark of the tracked store. The other
  // bits are 0, which keeps the data paths small for the solver.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < 8; i++) wdata[p][8*i+:8] = {1'b0, 5'd0, value[p][2*i+:2]};
      wdata[p][63] = mark[p];
    end
    for (int i = 0; i < 16; i++) sm_rsp_data[8*i+:8] = {6'd0, sm_rsp_value[2*i+:2]};
  end

  assign watch_addr = PLACE_ADDR[watch_place];

  fdsp_l1d u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .da_req(req[0]),
      .da_gnt(gnt[0]),
      .da_we(we[0]),
      .da_addr(addr[0]),
      .da_be(be[0]),
      .da_wdata(wdata[0]),
      .da_rvalid(rvalid[0]),
      .da_rdata(rdata[0]),
      .db_req(req[1]),
      .db_gnt(gnt[1]),
      .db_we(we[1]),
      .db_addr(addr[1]),
      .db_be(be[1]),
      .db_wdata(wdata[1]),
      .db_rvalid(rvalid[1]),
      .db_rdata(rdata[1]),
      .l1d_stall(l1d_stall),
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
      .sm_rsp_err(sm_rsp_err),
      .l1d_fault(l1d_fault)
  );

  fdsp_l1d_order_checker #(
      .MARKED(1'b1),
      .ONCE(1'b1),
      .LATCH_WATCH(1'b0),
      .BOUND(BOUND),
      .CHECK_USERS(CHECK_USERS),
      .CHECK_ONCE(CHECK_ONCE),
      .CHECK_ORDER(CHECK_ORDER),
      .CHECK_AGE(CHECK_AGE),
      .CHECK_BOUND(CHECK_BOUND),
      .COVER(COVER),
      .COVER_EXTERNAL(COVER_EXTERNAL)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .track(track),
      .track_port(track_port),
      .watch_addr(watch_addr),
      .pick(pick),
      .req(req),
      .gnt(gnt),
      .we(we),
      .addr(addr),
      .be(be),
      .wdata(wdata),
      .rvalid(rvalid),
      .rdata(rdata),
      .stall(l1d_stall),
      .win(u_dut.u_bank_arb.win),
      .line_en(u_dut.line.en),
      .port_en(u_dut.bank.en),
      .bank_write(u_dut.bank.en & u_dut.bank.we),
      .bank_lanes(u_dut.bank.lanes),
      .bank_wdata(u_dut.bank.wdata),
      .post_valid(u_dut.seq.post_valid),
      .post_addr(u_dut.seq.post_addr),
      .post_be(u_dut.seq.post_be),
      .post_wdata(u_dut.seq.post_wdata),
      .push_valid(u_dut.u_miss.store_push),
      .push_addr(u_dut.seq.addr),
      .push_be(u_dut.seq.be),
      .push_wdata(u_dut.seq.wdata),
      .reg_write({u_dut.reg_b.valid && u_dut.reg_b.we, u_dut.reg_a.valid && u_dut.reg_a.we}),
      .reg_wdata({u_dut.reg_b.wdata, u_dut.reg_a.wdata}),
      .fault_store({u_dut.fault_b.valid && u_dut.fault_b.store,
                    u_dut.fault_a.valid && u_dut.fault_a.store}),
      .fault_wdata({u_dut.sched_b.m1_wdata, u_dut.sched_a.m1_wdata}),
      .fault_load({u_dut.fault_b.valid && !u_dut.fault_b.store,
                   u_dut.fault_a.valid && !u_dut.fault_a.store}),
      .fault_addr({u_dut.fault_b.addr, u_dut.fault_a.addr})
  );

  // Keep the previous request and the fixed choices
  always_ff @(posedge clk) begin
    started <= 1'b1;
    req_q <= req;
    gnt_q <= gnt;
    we_q <= we;
    place_q <= place;
    be_q <= be;
    value_q <= value;
    mark_q <= mark;
    track_port_q <= track_port;
    watch_place_q <= watch_place;
  end

  watch_fixed :
  assume property (@(posedge clk) !started || watch_place == watch_place_q &&
      track_port == track_port_q);

  watch_in_memory :
  assume property (@(posedge clk) watch_place < 3'(WATCH_PLACES));

  // Narrow the ports to the two external doublewords where a job asks for it
  if (EXTERNAL_ONLY) begin : g_external
    external_places :
    assume property (@(posedge clk) (watch_place == 3'd4 || watch_place == 3'd5) &&
        (place[0] == 3'd4 || place[0] == 3'd5) && (place[1] == 3'd4 || place[1] == 3'd5));
  end

  // Hold a request with its fields until it is granted, as the cluster does
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    request_held :
    assume property (@(posedge clk) !started || !rst_n || !req_q[p] || gnt_q[p] ||
        req[p] && we[p] == we_q[p] && place[p] == place_q[p] && be[p] == be_q[p] &&
        value[p] == value_q[p] && mark[p] == mark_q[p]);

    // Mark the tracked store alone with bit 63 of its data
    store_marked :
    assume property (@(posedge clk) !(req[p] && gnt[p] && we[p]) || wdata[p][63] == pick[p]);
  end

  // Queue the kind of each request from its last beat until its response completes
  assign request_done = sm_req_valid && sm_req_ready && sm_req_last;
  assign response_taken = sm_rsp_valid && sm_rsp_ready;
  assign response_done = response_taken && sm_rsp_last;

  always_ff @(posedge clk) begin
    if (request_done) begin
      queue_kind[queue_tail] <= sm_req_kind;
      queue_watched[queue_tail] <= sm_req_kind == SM_READ_DWORD && sm_req_addr == watch_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head <= '0;
      queue_tail <= '0;
      queue_count <= '0;
      rsp_beat <= '0;
    end else begin
      queue_tail <= queue_tail + 3'(request_done);
      queue_head <= queue_head + 3'(response_done);
      queue_count <= queue_count + 4'(request_done) - 4'(response_done);
      if (response_done) begin
        rsp_beat <= '0;
      end else if (response_taken) begin
        rsp_beat <= rsp_beat + 1'b1;
      end
    end
  end

  // Apply accepted writes of the watched doubleword, and keep what a read of it saw
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      memory_known <= '0;
    end else if (sm_req_valid && sm_req_ready && sm_req_kind == SM_WRITE_DWORD &&
                 sm_req_addr == watch_addr) begin
      for (int i = 0; i < 8; i++) begin
        if (sm_req_wstrb[8*sm_req_addr[3]+i]) begin
          memory_known[i] <= 1'b1;
          memory_word[8*i+:8] <= sm_req_wdata[64*sm_req_addr[3]+8*i+:8];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sm_req_valid && sm_req_ready && sm_req_kind == SM_READ_DWORD &&
        sm_req_addr == watch_addr) begin
      read_word  <= memory_word;
      read_known <= memory_known;
    end
  end

  always_comb begin
    rsp_half = watch_addr[3] ? sm_rsp_data[127:64] : sm_rsp_data[63:0];
    for (int i = 0; i < 8; i++) read_mask[8*i+:8] = {8{read_known[i]}};
  end

  // Respond in request order, one beat per request but four for a read line
  response_owed :
  assume property (@(posedge clk) !sm_rsp_valid || queue_count != '0);

  response_last :
  assume property (@(posedge clk) !sm_rsp_valid ||
      sm_rsp_last == (queue_kind[queue_head] != SM_READ_LINE || rsp_beat == 2'd3));

  response_data :
  assume property (@(posedge clk) !sm_rsp_valid || !queue_watched[queue_head] ||
      ((rsp_half ^ read_word) & read_mask) == '0);

  if (CHECK_ORDER) begin : g_outstanding
    at_most_eight_outstanding :
    assert property (@(posedge clk) !rst_n || queue_count <= 4'(MAX_OUTSTANDING));
  end

endmodule
