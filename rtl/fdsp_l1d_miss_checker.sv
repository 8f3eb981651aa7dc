// Miss unit and shared-memory port checker

module fdsp_l1d_miss_checker
  import fdsp_l1d_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Blocking operations and posts
    input logic start,
    input blk_kind_e kind,
    input logic port,
    input logic done,
    input logic ret_valid,
    input logic ret_port,
    input logic [PORTS-1:0] post_valid,
    input logic [PORTS-1:0][31:3] post_addr,
    input logic [2:0] wbuf_free,

    // Writes as they are created
    input logic store_push,
    input logic [31:3] store_addr,
    input logic victim_push,
    input logic own_victim_push,
    input logic [31:6] victim_line,

    // Banks, line state and size
    input logic [BANKS-1:0] line_en,
    input logic tag_read,
    input logic tag_write,
    input logic tag_update,
    input logic lru_touch,
    input logic invalidate_all,
    input logic size_write,

    // Shared-memory port
    input logic sm_req_valid,
    input logic sm_req_ready,
    input logic [1:0] sm_req_kind,
    input logic [31:3] sm_req_addr,
    input logic sm_req_last,
    input logic [127:0] sm_req_wdata,
    input logic [15:0] sm_req_wstrb,
    input logic sm_rsp_valid,
    input logic sm_rsp_ready,
    input logic sm_rsp_last
);

  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_PTR_BITS = 3;
  localparam int unsigned COUNT_BITS = 5;
  localparam int unsigned BEAT_BITS = 2;
  localparam int unsigned REQUEST_BITS = 2 + 29 + 1 + 128 + 16;

  typedef struct packed {
    logic line;
    logic [31:3] addr;
  } write_t;

  // Operation in progress
  logic active;
  blk_kind_e active_kind;
  logic active_port;
  logic ret_seen;
  logic own_victim;
  logic load_kind;

  // Request beats
  logic [REQUEST_BITS-1:0] request;
  logic accepted;
  logic line_open;
  logic [BEAT_BITS-1:0] line_beat;
  logic [31:3] line_addr;
  logic first_beat;
  logic write_kind;
  logic write_done;

  // Writes created and not yet accepted, oldest first
  write_t created[ORDER_DEPTH];
  write_t created_entry[3];
  logic [2:0] create_valid;
  logic [ORDER_PTR_BITS-1:0] created_head;
  logic [ORDER_PTR_BITS-1:0] created_tail;
  logic [COUNT_BITS-1:0] created_count;
  logic [COUNT_BITS-1:0] writes_open;
  logic [1:0] creates;
  write_t oldest_write;

  // Requests accepted and not yet answered
  logic [1:0] outstanding_kind[ORDER_DEPTH];
  logic [ORDER_PTR_BITS-1:0] outstanding_head;
  logic [ORDER_PTR_BITS-1:0] outstanding_tail;
  logic [COUNT_BITS-1:0] outstanding;
  logic [BEAT_BITS-1:0] response_beat;
  logic response_line;
  logic response_end;
  logic response_take;

  logic uses_line_state;

  // Follow the blocking operation
  assign load_kind = active_kind == BLK_LOAD_MISS || active_kind == BLK_LOAD_UNCACHED;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      ret_seen <= 1'b0;
      own_victim <= 1'b0;
    end else begin
      if (start) begin
        active <= 1'b1;
        ret_seen <= 1'b0;
        own_victim <= 1'b0;
      end else if (done) begin
        active <= 1'b0;
      end
      if (ret_valid) begin
        ret_seen <= 1'b1;
      end
      if (own_victim_push) begin
        own_victim <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      active_kind <= kind;
      active_port <= port;
    end
  end

  // Follow the request beats
  assign request = {sm_req_kind, sm_req_addr, sm_req_last, sm_req_wdata, sm_req_wstrb};
  assign accepted = sm_req_valid && sm_req_ready;
  assign first_beat = !line_open;
  assign write_kind = sm_req_kind == SM_WRITE_LINE || sm_req_kind == SM_WRITE_DWORD;
  assign write_done = accepted && write_kind && sm_req_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_open <= 1'b0;
      line_beat <= '0;
    end else if (accepted && sm_req_kind == SM_WRITE_LINE) begin
      line_open <= !sm_req_last;
      line_beat <= sm_req_last ? '0 : line_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accepted && first_beat) begin
      line_addr <= sm_req_addr;
    end
  end

  // Record writes in the order they are created
  assign create_valid = {victim_push, store_push || post_valid[PORT_B], post_valid[PORT_A]};

  always_comb begin
    created_entry[0] = '{line: 1'b0, addr: post_addr[PORT_A]};
    created_entry[1] = store_push ?
    '{line: 1'b0, addr: store_addr}
    :
    '{line: 1'b0, addr: post_addr[PORT_B]};
    created_entry[2] = '{line: 1'b1, addr: {victim_line, 3'b000}};
  end

  assign creates = 2'(create_valid[0]) + 2'(create_valid[1]) + 2'(create_valid[2]);
  assign oldest_write = created[created_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      created_tail <= '0;
    end else begin
      created_tail <= created_tail + ORDER_PTR_BITS'(creates);
    end
  end

  always_ff @(posedge clk) begin
    if (create_valid[0]) begin
      created[created_tail] <= created_entry[0];
    end
    if (create_valid[1]) begin
      created[created_tail+ORDER_PTR_BITS'(create_valid[0])] <= created_entry[1];
    end
    if (create_valid[2]) begin
      created[created_tail+ORDER_PTR_BITS'(create_valid[0])+
          ORDER_PTR_BITS'(create_valid[1])] <= created_entry[2];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      created_head  <= '0;
      created_count <= '0;
      writes_open   <= '0;
    end else begin
      created_head <= created_head + ORDER_PTR_BITS'(accepted && first_beat && write_kind);
      created_count <= created_count + COUNT_BITS'(creates) -
          COUNT_BITS'(accepted && first_beat && write_kind);
      writes_open <= writes_open + COUNT_BITS'(creates) - COUNT_BITS'(write_done);
    end
  end

  // Count requests until their last response beat
  assign response_take = sm_rsp_valid && sm_rsp_ready;
  assign response_line = outstanding_kind[outstanding_head] == SM_READ_LINE;
  assign response_end = response_take &&
      (!response_line || response_beat == BEAT_BITS'(LINE_BEATS - 1));

  always_ff @(posedge clk) begin
    if (accepted && first_beat) begin
      outstanding_kind[outstanding_tail] <= sm_req_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_head <= '0;
      outstanding_tail <= '0;
      outstanding <= '0;
      response_beat <= '0;
    end else begin
      outstanding_head <= outstanding_head + ORDER_PTR_BITS'(response_end && outstanding != '0);
      outstanding_tail <= outstanding_tail + ORDER_PTR_BITS'(accepted && first_beat);
      outstanding <= outstanding + COUNT_BITS'(accepted && first_beat) -
          COUNT_BITS'(response_end && outstanding != '0);
      if (response_take && outstanding != '0) begin
        response_beat <= response_end ? '0 : response_beat + 1'b1;
      end
    end
  end

  assign uses_line_state = line_en != '0 || tag_read || tag_write || tag_update || lru_touch ||
      invalidate_all;

  // Reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !sm_req_valid && !sm_rsp_ready);

  response_ready_after_reset :
  assert property (@(posedge clk) rst_n |=> sm_rsp_ready);

  // Request handshake
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && !sm_req_ready |=> sm_req_valid && $stable(
      request
  ));

  // Beats of a write line
  line_beats_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && line_open |-> sm_req_kind == SM_WRITE_LINE && sm_req_addr == line_addr);

  line_last_on_fourth :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && sm_req_kind == SM_WRITE_LINE |->
      sm_req_last == (line_open && line_beat == BEAT_BITS'(LINE_BEATS - 1)) &&
      sm_req_addr[5:3] == '0 && sm_req_wstrb == '1);

  single_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && sm_req_kind != SM_WRITE_LINE |-> sm_req_last);

  read_without_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && !write_kind |-> sm_req_wdata == '0 && sm_req_wstrb == '0);

  dword_strobes_in_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && sm_req_kind == SM_WRITE_DWORD |->
      (sm_req_addr[3] ? sm_req_wstrb[7:0] : sm_req_wstrb[15:8]) == '0);

  // Requests outstanding and responses in order
  outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= COUNT_BITS'(MAX_OUTSTANDING));

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sm_rsp_valid |-> outstanding != '0);

  response_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_rsp_valid && outstanding != '0 |->
      sm_rsp_last == (!response_line || response_beat == BEAT_BITS'(LINE_BEATS - 1)));

  // Writes leave in the order they were created
  write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && first_beat && write_kind |->
      created_count != '0 && oldest_write.addr == sm_req_addr &&
      oldest_write.line == (sm_req_kind == SM_WRITE_LINE));

  // The queue holds the four entries and a victim, and the request register one more
  queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      created_count <= COUNT_BITS'(WBUF_ENTRIES + 2));

  // Reads wait for every older write except the miss's own victim
  read_behind_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_req_valid && !write_kind |->
      writes_open == ((sm_req_kind == SM_READ_LINE && own_victim) ? COUNT_BITS'(1) : '0));

  // One done per start, one return per blocking load
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active);

  done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> active && !start);

  return_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid |-> active && load_kind && !ret_seen && ret_port == active_port);

  return_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) done && load_kind |-> ret_seen || ret_valid);

  // Banks and line state only inside the operation
  line_state_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) uses_line_state |-> active || start);

  size_write_in_size_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      size_write |-> active && active_kind == BLK_SIZE);

  // Posts within the free entries, never inside an operation
  posts_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      3'(post_valid[PORT_A]) + 3'(post_valid[PORT_B]) <= wbuf_free);

  no_post_in_operation :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid != '0 |-> !active && !start);

endmodule

bind fdsp_l1d_miss fdsp_l1d_miss_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(seq.start),
    .kind(seq.kind),
    .port(seq.port),
    .done(seq.done),
    .ret_valid(seq.ret_valid),
    .ret_port(seq.ret_port),
    .post_valid(seq.post_valid),
    .post_addr(seq.post_addr),
    .wbuf_free(seq.wbuf_free),
    .store_push(store_push),
    .store_addr(op_addr),
    .victim_push(wq_victim_push),
    .own_victim_push(miss_victim_push),
    .victim_line(wq_victim_line),
    .line_en(line.en),
    .tag_read(tag.read),
    .tag_write(tag.write),
    .tag_update(tag.update),
    .lru_touch(tag.lru_touch),
    .invalidate_all(tag.invalidate_all),
    .size_write(cfg.size_write),
    .sm_req_valid(sm_req_valid),
    .sm_req_ready(sm_req_ready),
    .sm_req_kind(sm_req_kind),
    .sm_req_addr(sm_req_addr),
    .sm_req_last(sm_req_last),
    .sm_req_wdata(sm_req_wdata),
    .sm_req_wstrb(sm_req_wstrb),
    .sm_rsp_valid(sm_rsp_valid),
    .sm_rsp_ready(sm_rsp_ready),
    .sm_rsp_last(sm_rsp_last)
);
