// Blocking operations and the shared-memory port

module fdsp_l1d_miss
  import fdsp_l1d_pkg::*;
(
    input logic clk,
    input logic rst_n,
    fdsp_l1d_cfg_if.maint cfg,
    fdsp_l1d_seq_if.miss seq,
    fdsp_l1d_line_if.sequencer line,
    fdsp_l1d_tag_seq_if.sequencer tag,
    fdsp_l1d_fault_if.source fault,
    output logic sm_req_valid,
    input logic sm_req_ready,
    output logic [1:0] sm_req_kind,
    output logic [31:3] sm_req_addr,
    output logic sm_req_last,
    output logic [127:0] sm_req_wdata,
    output logic [15:0] sm_req_wstrb,
    input logic sm_rsp_valid,
    output logic sm_rsp_ready,
    input logic [127:0] sm_rsp_data,
    // The beat count ends a response, and the bound checker compares sm_rsp_last with it
    /* verilator lint_off UNUSEDSIGNAL */
    input logic sm_rsp_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic sm_rsp_err
);

  localparam int unsigned PENDING_PTR_BITS = 3;
  localparam int unsigned PENDING_COUNT_BITS = 4;
  localparam int unsigned BEAT_BITS = 2;
  localparam int unsigned WAY_SET_BITS = 5;

  typedef enum logic [2:0] {
    OP_IDLE,
    OP_LOOKUP,
    OP_VICTIM_READ,
    OP_VICTIM_CAPTURE,
    OP_READ,
    OP_STORE,
    OP_MAINT
  } op_state_e;

  typedef struct packed {
    sm_kind_e kind;
    logic port;
    logic [31:3] addr;
  } pending_t;

  // Blocking operation
  op_state_e op_state;
  blk_kind_e op_kind;
  logic op_port;
  logic [31:3] op_addr;
  logic [7:0] op_be;
  logic [63:0] op_wdata;
  set_t op_set;
  logic victim_way;
  logic victim_dirty;
  row_t fill_row;
  logic done_set;
  logic maint_start;
  logic maint_active;
  logic maint_done;

  // Read waiting for the port
  logic read_pending;
  sm_kind_e read_kind;

  // Write queue
  logic store_push;
  logic miss_victim_push;
  logic wq_victim_push;
  logic wq_victim_way;
  logic [31:6] wq_victim_line;
  logic wq_victim_release;
  logic beat_valid;
  logic beat_first;
  logic beat_line;
  logic beat_last;
  logic beat_port;
  logic [31:3] beat_addr;
  logic [127:0] beat_wdata;
  logic [15:0] beat_wstrb;
  logic beat_take;
  logic writes_ahead;
  logic wq_empty;
  logic victim_free;
  logic writes_idle;

  // Maintenance walk
  logic maint_victim_push;
  logic maint_victim_way;
  logic [31:6] maint_victim_line;
  fdsp_l1d_tag_seq_if maint_tag ();
  fdsp_l1d_line_if maint_line ();

  // Request register
  logic out_first;
  logic out_free;
  logic room;
  logic load_read;
  logic request_accepted;

  // Requests in flight, oldest first
  pending_t pending[MAX_OUTSTANDING];
  logic [PENDING_PTR_BITS-1:0] pending_head;
  logic [PENDING_PTR_BITS-1:0] pending_tail;
  logic [PENDING_COUNT_BITS-1:0] pending_count;
  logic [PENDING_COUNT_BITS-1:0] accepted_count;
  logic pending_push;
  pending_t pending_entry;
  pending_t oldest;

  // Response
  logic response_take;
  logic response_line;
  logic response_complete;
  logic response_failed;
  logic [BEAT_BITS-1:0] response_beat;
  logic response_error;
  logic [63:0] response_dword;

  // Fill beat, registered
  logic fill_valid;
  logic fill_last;
  logic fill_failed;
  logic [BEAT_BITS-1:0] fill_beat;
  logic [127:0] fill_data;
  logic [BEAT_BITS-1:0] fill_pair;
  logic [BEAT_BITS-1:0] fill_banks;
  logic return_load;

  // Track the blocking operation
  assign op_set = set_of(cfg.size_code, op_addr);
  assign maint_start = seq.start && (seq.kind == BLK_MAINT || seq.kind == BLK_SIZE);
  assign maint_active = op_state == OP_MAINT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_state <= OP_IDLE;
    end else begin
      case (op_state)
        OP_IDLE: begin
          if (seq.start) begin
            case (seq.kind)
              BLK_LOAD_MISS: op_state <= OP_LOOKUP;
              BLK_LOAD_UNCACHED: op_state <= OP_READ;
              BLK_STORE_FULL: op_state <= OP_STORE;
              default: op_state <= OP_MAINT;
            endcase
          end
        end
        OP_LOOKUP: op_state <= OP_VICTIM_READ;
        OP_VICTIM_READ: begin
          if (!victim_dirty) begin
            op_state <= OP_READ;
          end else if (victim_free) begin
            op_state <= OP_VICTIM_CAPTURE;
          end
        end
        OP_VICTIM_CAPTURE: op_state <= OP_READ;
        OP_READ, OP_STORE, OP_MAINT: begin
          if (done_set) begin
            op_state <= OP_IDLE;
          end
        end
        default: op_state <= OP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (seq.start && op_state == OP_IDLE) begin
      op_kind <= seq.kind;
      op_port <= seq.port;
      op_addr <= seq.addr;
      op_be <= seq.be;
      op_wdata <= seq.wdata;
    end
  end

  // Pick the victim way and its row
  always_ff @(posedge clk) begin
    if (op_state == OP_LOOKUP) begin
      victim_way <= tag.state_lru;
      victim_dirty <= tag.state_valid[tag.state_lru] && tag.state_dirty[tag.state_lru];
      fill_row <= line_row(cfg.size_code, tag.state_lru, op_set);
    end
  end

  // Queue the read once the write ahead of it is known
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else if (load_read) begin
      read_pending <= 1'b0;
    end else if (op_state == OP_IDLE && seq.start && seq.kind == BLK_LOAD_UNCACHED) begin
      read_pending <= 1'b1;
    end else if (op_state == OP_VICTIM_READ && !victim_dirty) begin
      read_pending <= 1'b1;
    end else if (op_state == OP_VICTIM_CAPTURE) begin
      read_pending <= 1'b1;
    end
  end

  assign read_kind = op_kind == BLK_LOAD_MISS ? SM_READ_LINE : SM_READ_DWORD;

  // Post the waiting store and capture the victim
  assign store_push = op_state == OP_STORE && seq.wbuf_free != '0;
  assign miss_victim_push = op_state == OP_VICTIM_CAPTURE;

  assign wq_victim_push = miss_victim_push || maint_victim_push;
  assign wq_victim_way = maint_active ? maint_victim_way : victim_way;
  assign wq_victim_line = maint_active ? maint_victim_line :
      {tag.read_tag[victim_way], op_set[WAY_SET_BITS-1:0]};
  assign wq_victim_release = load_read;

  fdsp_l1d_wqueue u_wqueue (
      .clk(clk),
      .rst_n(rst_n),
      .post_valid(seq.post_valid),
      .post_addr(seq.post_addr),
      .post_be(seq.post_be),
      .post_wdata(seq.post_wdata),
      .store_push(store_push),
      .store_port(op_port),
      .store_addr(op_addr),
      .store_be(op_be),
      .store_wdata(op_wdata),
      .victim_push(wq_victim_push),
      .victim_hold(miss_victim_push),
      .victim_way(wq_victim_way),
      .victim_port(op_port),
      .victim_line(wq_victim_line),
      .bank_rdata(line.rdata),
      .victim_release(wq_victim_release),
      .beat_valid(beat_valid),
      .beat_first(beat_first),
      .beat_line(beat_line),
      .beat_last(beat_last),
      .beat_port(beat_port),
      .beat_addr(beat_addr),
      .beat_wdata(beat_wdata),
      .beat_wstrb(beat_wstrb),
      .beat_take(beat_take),
      .writes_ahead(writes_ahead),
      .empty(wq_empty),
      .victim_free(victim_free),
      .dword_free(seq.wbuf_free)
  );

  // Run maintenance and size changes
  assign writes_idle = wq_empty && pending_count == '0;

  fdsp_l1d_maint u_maint (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tag(maint_tag.sequencer),
      .line(maint_line.sequencer),
      .start(maint_start && op_state == OP_IDLE),
      .size_change(seq.kind == BLK_SIZE),
      .command(seq.wdata[2:0]),
      .victim_free(victim_free),
      .writes_idle(writes_idle),
      .victim_push(maint_victim_push),
      .victim_way(maint_victim_way),
      .victim_line(maint_victim_line),
      .done(maint_done)
  );

  assign maint_tag.read_tag = tag.read_tag;
  assign maint_tag.state_valid = tag.state_valid;
  assign maint_tag.state_dirty = tag.state_dirty;
  assign maint_tag.state_lru = tag.state_lru;
  assign maint_line.rdata = line.rdata;

  // Load the request register, oldest write first
  assign out_free = !sm_req_valid || sm_req_ready;
  assign room = pending_count < PENDING_COUNT_BITS'(MAX_OUTSTANDING);
  assign beat_take = out_free && beat_valid && (room || !beat_first);
  assign load_read = out_free && read_pending && !writes_ahead && room && !beat_valid;
  assign request_accepted = sm_req_valid && sm_req_ready && out_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sm_req_valid <= 1'b0;
    end else if (load_read || beat_take) begin
      sm_req_valid <= 1'b1;
    end else if (sm_req_ready) begin
      sm_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sm_req_kind <= '0;
      sm_req_addr <= '0;
      sm_req_last <= 1'b0;
      sm_req_wdata <= '0;
      sm_req_wstrb <= '0;
      out_first <= 1'b0;
    end else if (load_read) begin
      sm_req_kind <= read_kind;
      sm_req_addr <= op_addr;
      sm_req_last <= 1'b1;
      sm_req_wdata <= '0;
      sm_req_wstrb <= '0;
      out_first <= 1'b1;
    end else if (beat_take) begin
      sm_req_kind <= beat_line ? SM_WRITE_LINE : SM_WRITE_DWORD;
      sm_req_addr <= beat_addr;
      sm_req_last <= beat_last;
      sm_req_wdata <= beat_wdata;
      sm_req_wstrb <= beat_wstrb;
      out_first <= beat_first;
    end
  end

  // Remember each request until its response
  assign pending_push = load_read || (beat_take && beat_first);
  assign pending_entry.kind = load_read ? read_kind : (beat_line ? SM_WRITE_LINE : SM_WRITE_DWORD);
  assign pending_entry.port = load_read ? op_port : beat_port;
  assign pending_entry.addr = load_read ? op_addr : beat_addr;
  assign oldest = pending[pending_head];

  always_ff @(posedge clk) begin
    if (pending_push) begin
      pending[pending_tail] <= pending_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_head   <= '0;
      pending_tail   <= '0;
      pending_count  <= '0;
      accepted_count <= '0;
    end else begin
      pending_head <= pending_head + PENDING_PTR_BITS'(response_complete);
      pending_tail <= pending_tail + PENDING_PTR_BITS'(pending_push);
      pending_count <= pending_count + PENDING_COUNT_BITS'(pending_push) -
          PENDING_COUNT_BITS'(response_complete);
      accepted_count <= accepted_count + PENDING_COUNT_BITS'(request_accepted) -
          PENDING_COUNT_BITS'(response_complete);
    end
  end

  // Accept every response beat from the cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sm_rsp_ready <= 1'b0;
    end else begin
      sm_rsp_ready <= 1'b1;
    end
  end

  // Match the beat to the oldest accepted request. A beat with nothing accepted is dropped so
  // that a stray response cannot complete a request still waiting in the request register.
  assign response_take = sm_rsp_valid && sm_rsp_ready && accepted_count != '0;
  assign response_line = oldest.kind == SM_READ_LINE;
  assign response_complete = response_take &&
      (!response_line || response_beat == BEAT_BITS'(LINE_BEATS - 1));
  assign response_failed = response_error || sm_rsp_err;
  assign response_dword = oldest.addr[3] ? sm_rsp_data[127:64] : sm_rsp_data[63:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_beat  <= '0;
      response_error <= 1'b0;
    end else if (response_complete) begin
      response_beat  <= '0;
      response_error <= 1'b0;
    end else if (response_take) begin
      response_beat  <= response_beat + 1'b1;
      response_error <= response_failed;
    end
  end

  // Register each fill beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= response_take && response_line;
    end
  end

  always_ff @(posedge clk) begin
    if (response_take && response_line) begin
      fill_data   <= sm_rsp_data;
      fill_beat   <= response_beat;
      fill_last   <= response_complete;
      fill_failed <= response_failed;
    end
  end

  // Return the load data from its beat
  assign return_load = response_take &&
      (oldest.kind == SM_READ_DWORD || (response_line && response_beat == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq.ret_valid <= 1'b0;
    end else begin
      seq.ret_valid <= return_load;
    end
  end

  always_ff @(posedge clk) begin
    if (return_load) begin
      seq.ret_port <= oldest.port;
      seq.ret_data <= response_dword;
    end
  end

  // Report a failed response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault.valid <= 1'b0;
    end else begin
      fault.valid <= response_complete && response_failed;
    end
  end

  always_ff @(posedge clk) begin
    if (response_complete) begin
      case (oldest.kind)
        SM_READ_LINE: fault.cause <= CAUSE_FILL_ERROR;
        SM_READ_DWORD: fault.cause <= CAUSE_UNCACHED_ERROR;
        default: fault.cause <= CAUSE_WRITE_ERROR;
      endcase
      fault.port  <= oldest.port;
      fault.store <= oldest.kind == SM_WRITE_LINE || oldest.kind == SM_WRITE_DWORD;
      fault.addr  <= oldest.addr;
    end
  end

  assign fault.region = '0;

  // End the operation
  assign done_set = store_push || maint_done ||
      (op_state == OP_READ && response_complete &&
       (oldest.kind == SM_READ_LINE || oldest.kind == SM_READ_DWORD));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq.done <= 1'b0;
    end else begin
      seq.done <= done_set;
    end
  end

  // Drive the banks and line state for the miss, or pass the walk through
  assign fill_pair  = op_addr[5:4] + fill_beat;
  assign fill_banks = {fill_pair[1] ^ victim_way, fill_pair[0]};

  always_comb begin
    line.en = '0;
    line.we = 1'b0;
    line.row = fill_row;
    line.wdata = '0;

    tag.read = 1'b0;
    tag.read_set = op_set;
    tag.write = 1'b0;
    tag.write_set = op_set;
    tag.write_way = victim_way;
    tag.write_tag = op_addr[31:TAG_LSB];
    tag.state_set = op_set;
    tag.update = 1'b0;
    tag.update_set = op_set;
    tag.update_way = victim_way;
    tag.update_valid = 1'b0;
    tag.update_dirty = 1'b0;
    tag.lru_touch = 1'b0;
    tag.lru_set = op_set;
    tag.lru_way = victim_way;
    tag.invalidate_all = 1'b0;

    if (maint_active) begin
      line.en = maint_line.en;
      line.we = maint_line.we;
      line.row = maint_line.row;
      line.wdata = maint_line.wdata;

      tag.read = maint_tag.read;
      tag.read_set = maint_tag.read_set;
      tag.state_set = maint_tag.state_set;
      tag.update = maint_tag.update;
      tag.update_set = maint_tag.update_set;
      tag.update_way = maint_tag.update_way;
      tag.update_valid = maint_tag.update_valid;
      tag.update_dirty = maint_tag.update_dirty;
      tag.invalidate_all = maint_tag.invalidate_all;
    end else if (op_state == OP_VICTIM_READ && (!victim_dirty || victim_free)) begin
      // Evict the victim now, because a failed fill must leave the way invalid
      tag.update = 1'b1;
      line.en = victim_dirty ? '1 : '0;
      tag.read = victim_dirty;
    end else if (fill_valid) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        line.en[bank] = (bank >> 1) == int'(fill_banks);
        line.wdata[bank] = bank[0] ? fill_data[127:64] : fill_data[63:0];
      end
      line.we = 1'b1;

      tag.write = fill_last && !fill_failed;
      tag.update = fill_last && !fill_failed;
      tag.update_valid = 1'b1;
      tag.lru_touch = fill_last && !fill_failed;
    end
  end

endmodule
