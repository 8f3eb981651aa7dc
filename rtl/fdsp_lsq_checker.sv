// Load/store queue checker

module fdsp_lsq_checker
  import fdsp_pkg::*;
#(
    parameter int unsigned RQ_DEPTH   = 8,
    parameter int unsigned RQ_COUNT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic in_valid,
    input logic in_store,
    input mem_type_e in_mem_type,
    input logic [31:0] in_addr,
    input logic [31:3] in_block_mask,
    input logic req,
    input logic gnt,
    input logic we,
    input logic [31:3] addr,
    input logic [7:0] be,
    input logic [63:0] wdata,
    input logic rvalid,
    input logic stall_req,
    input logic [RQ_COUNT_W-1:0] rq_count,
    input logic rq_push,
    input logic [1:0] rq_pop
);

  localparam int unsigned OUTSTANDING_W = 5;
  localparam int unsigned REQUEST_W = 1 + 29 + 8 + 64;

  logic transfer;
  logic [REQUEST_W-1:0] request;
  logic in_split;
  logic [1:0] transfers_left;
  logic [1:0] transfers_total;
  logic [1:0] left_after;
  logic access_store;
  logic [31:3] first_word;
  logic [31:3] block_mask;
  logic [31:3] second_word;
  logic [OUTSTANDING_W-1:0] loads_outstanding;

  assign transfer = req && gnt;
  assign request  = {we, addr, be, wdata};

  // Count the transfers each access owes the port.
  // Blocks are 8-byte aligned, so a block end is also a 64-bit boundary and circular accesses
  // split by the same rule.
  always_comb begin
    case (in_mem_type)
      LD_NW:   in_split = in_addr[2:0] > 3'd4;
      LD_NDW:  in_split = in_addr[2:0] != 3'd0;
      default: in_split = 1'b0;
    endcase
  end

  assign left_after = transfers_left - 2'(transfer);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      transfers_left  <= '0;
      transfers_total <= '0;
    end else if (!stall) begin
      transfers_left  <= in_valid ? (in_split ? 2'd2 : 2'd1) : 2'd0;
      transfers_total <= in_valid ? (in_split ? 2'd2 : 2'd1) : 2'd0;
    end else begin
      transfers_left <= left_after;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && in_valid) begin
      access_store <= in_store;
      first_word   <= in_addr[31:3];
      block_mask   <= in_block_mask;
    end
  end

  // Step to the next word, back to the block start past a circular block end
  always_comb begin
    second_word = first_word + 1'b1;
    for (int i = 3; i < 32; i++) begin
      if (!block_mask[i]) second_word[i] = first_word[i];
    end
  end

  // Track loads granted and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loads_outstanding <= '0;
    end else begin
      loads_outstanding <= loads_outstanding + OUTSTANDING_W'(transfer && !we) -
          OUTSTANDING_W'(rvalid);
    end
  end

  // Port protocol
  no_request_in_reset :
  assert property (@(posedge clk) !rst_n |=> !req);

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req && !gnt |=> req && $stable(request));

  no_response_unasked :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> loads_outstanding != '0);

  // Exactly one grant per transfer
  no_extra_request :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> transfers_left != 2'd0);

  no_lost_request :
  assert property (@(posedge clk) disable iff (!rst_n) !stall |-> left_after == 2'd0);

  request_matches_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      req |-> we == access_store &&
      addr == ((transfers_left == transfers_total) ? first_word : second_word));

  block_mask_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_block_mask & (in_block_mask + 1'b1)) == '0);

  stall_covers_request :
  assert property (@(posedge clk) disable iff (!rst_n) stall_req |-> stall);

  // Return queue bounds
  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_count + RQ_COUNT_W'(rq_push) - RQ_COUNT_W'(rq_pop) <= RQ_COUNT_W'(RQ_DEPTH));

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rq_count >= RQ_COUNT_W'(rq_pop));

endmodule

bind fdsp_lsq fdsp_lsq_checker #(
    .RQ_DEPTH  (RQ_DEPTH),
    .RQ_COUNT_W(RQ_COUNT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stall(stall),
    .in_valid(lsq.valid),
    .in_store(lsq.store),
    .in_mem_type(lsq.mem_type),
    .in_addr(lsq.addr),
    .in_block_mask(lsq.block_mask),
    .req(mem.req),
    .gnt(gnt),
    .we(mem.we),
    .addr(mem.addr),
    .be(mem.be),
    .wdata(mem.wdata),
    .rvalid(rvalid),
    .stall_req(stall_req),
    .rq_count(rq_count),
    .rq_push(rq_push),
    .rq_pop(rq_pop)
);
