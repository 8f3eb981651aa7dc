// Controller port checker

module fdsp_l1d_top_checker
  import fdsp_l1d_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Data ports, A in bit 0
    input logic [PORTS-1:0] req,
    input logic [PORTS-1:0] gnt,
    input logic [PORTS-1:0] we,
    input logic [PORTS-1:0] rvalid,
    input logic l1d_stall,

    // Shared-memory port
    input logic sm_req_valid,
    input logic sm_req_ready,
    input sm_kind_e sm_req_kind,
    input logic [31:3] sm_req_addr,
    input logic sm_req_last,
    input logic [127:0] sm_req_wdata,
    input logic [15:0] sm_req_wstrb,
    input logic sm_rsp_valid,
    input logic sm_rsp_ready,

    input logic l1d_fault
);

  localparam int unsigned LOAD_COUNT_BITS = 5;
  localparam int unsigned KIND_QUEUE_DEPTH = 16;
  localparam int unsigned KIND_PTR_BITS = 4;
  localparam int unsigned KIND_COUNT_BITS = 5;
  localparam int unsigned BEAT_BITS = 2;
  localparam int unsigned HALF_BITS = 64;
  localparam int unsigned HALF_BYTES = 8;

  logic [PORTS-1:0][LOAD_COUNT_BITS-1:0] loads_waiting;
  logic [PORTS-1:0] load_granted;
  logic [PORTS-1:0] load_granted_before;

  logic request_taken;
  logic first_beat;
  logic [BEAT_BITS-1:0] line_beat;
  logic [31:3] line_addr;
  sm_kind_e kind_queue[KIND_QUEUE_DEPTH];
  logic [KIND_PTR_BITS-1:0] queue_head;
  logic [KIND_PTR_BITS-1:0] queue_tail;
  logic [KIND_COUNT_BITS-1:0] outstanding;
  logic [BEAT_BITS-1:0] response_beat;
  logic response_taken;
  logic response_done;
  logic [HALF_BITS-1:0] other_half_data;
  logic [HALF_BYTES-1:0] other_half_strobes;

  // Count granted loads not yet answered
  // A load granted in the previous cycle is counted but cannot be answered yet, because load data
  // comes two cycles after the grant at the earliest.
  assign load_granted = req & gnt & ~we;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loads_waiting <= '0;
      load_granted_before <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        loads_waiting[p] <= loads_waiting[p] + LOAD_COUNT_BITS'(load_granted[p]) -
            LOAD_COUNT_BITS'(rvalid[p]);
      end
      load_granted_before <= load_granted;
    end
  end

  // Data ports in and after reset
  no_grant_after_reset_a :
  assert property (@(posedge clk) !rst_n |=> !gnt[PORT_A]);

  no_grant_after_reset_b :
  assert property (@(posedge clk) !rst_n |=> !gnt[PORT_B]);

  no_stall_after_reset :
  assert property (@(posedge clk) !rst_n |=> !l1d_stall);

  // Data ports in operation
  for (genvar p = 0; p < PORTS; p++) begin : g_port

    no_grant_in_stall :
    assert property (@(posedge clk) disable iff (!rst_n) l1d_stall |-> !gnt[p]);

    rvalid_for_granted_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        rvalid[p] |-> loads_waiting[p] > LOAD_COUNT_BITS'(load_granted_before[p]));

  end

  // Follow the shared-memory requests
  assign request_taken = sm_req_valid && sm_req_ready;
  assign first_beat = line_beat == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_beat <= '0;
    end else if (request_taken && sm_req_kind == SM_WRITE_LINE) begin
      line_beat <= line_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (request_taken && first_beat) begin
      line_addr <= sm_req_addr;
    end
  end

  // Queue the kind of each request until its response completes
  assign response_taken = sm_rsp_valid && sm_rsp_ready;
  assign response_done = response_taken &&
      (kind_queue[queue_head] != SM_READ_LINE || response_beat == BEAT_BITS'(LINE_BEATS - 1));

  always_ff @(posedge clk) begin
    if (request_taken && first_beat) begin
      kind_queue[queue_tail] <= sm_req_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head <= '0;
      queue_tail <= '0;
      outstanding <= '0;
      response_beat <= '0;
    end else begin
      if (request_taken && first_beat) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (response_done) begin
        queue_head <= queue_head + 1'b1;
        response_beat <= '0;
      end else if (response_taken) begin
        response_beat <= response_beat + 1'b1;
      end
      outstanding <= outstanding + KIND_COUNT_BITS'(request_taken && first_beat) -
          KIND_COUNT_BITS'(response_done);
    end
  end

  // Shared-memory port in and after reset
  no_request_after_reset :
  assert property (@(posedge clk) !rst_n |=> !sm_req_valid);

  no_response_ready_after_reset :
  assert property (@(posedge clk) !rst_n |=> !sm_rsp_ready);

  response_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |=> sm_rsp_ready);

  // Request handshake
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && !sm_req_ready |=> sm_req_valid &&
      $stable(
      {sm_req_kind, sm_req_addr, sm_req_last, sm_req_wdata, sm_req_wstrb}
  ));

  // Request fields by kind
  assign other_half_data = sm_req_addr[3] ? sm_req_wdata[0+:HALF_BITS] :
      sm_req_wdata[HALF_BITS+:HALF_BITS];
  assign other_half_strobes = sm_req_addr[3] ? sm_req_wstrb[0+:HALF_BYTES] :
      sm_req_wstrb[HALF_BYTES+:HALF_BYTES];

  line_beats_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && !first_beat |-> sm_req_kind == SM_WRITE_LINE && sm_req_addr == line_addr);

  line_last_on_fourth :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && sm_req_kind == SM_WRITE_LINE |->
      sm_req_last == (line_beat == BEAT_BITS'(LINE_BEATS - 1)));

  line_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && sm_req_kind == SM_WRITE_LINE |-> sm_req_addr[5:3] == '0 &&
      sm_req_wstrb == '1);

  single_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && sm_req_kind != SM_WRITE_LINE |-> sm_req_last);

  read_without_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && (sm_req_kind == SM_READ_LINE || sm_req_kind == SM_READ_DWORD) |->
      sm_req_wdata == '0 && sm_req_wstrb == '0);

  write_doubleword_in_its_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && sm_req_kind == SM_WRITE_DWORD |-> other_half_data == '0 &&
      other_half_strobes == '0);

  // Outstanding requests
  // A response with nothing outstanding is the shared-memory side's fault, and it leaves the
  // count meaningless, so it is reported here too.
  response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) sm_rsp_valid |-> outstanding != '0);

  at_most_eight_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= KIND_COUNT_BITS'(MAX_OUTSTANDING));

  // Fault line
  no_fault_after_reset :
  assert property (@(posedge clk) !rst_n |=> !l1d_fault);

endmodule

bind fdsp_l1d fdsp_l1d_top_checker u_top_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req({db_req, da_req}),
    .gnt({db_gnt, da_gnt}),
    .we({db_we, da_we}),
    .rvalid({db_rvalid, da_rvalid}),
    .l1d_stall(l1d_stall),
    .sm_req_valid(sm_req_valid),
    .sm_req_ready(sm_req_ready),
    .sm_req_kind(fdsp_l1d_pkg::sm_kind_e'(sm_req_kind)),
    .sm_req_addr(sm_req_addr),
    .sm_req_last(sm_req_last),
    .sm_req_wdata(sm_req_wdata),
    .sm_req_wstrb(sm_req_wstrb),
    .sm_rsp_valid(sm_rsp_valid),
    .sm_rsp_ready(sm_rsp_ready),
    .l1d_fault(l1d_fault)
);
