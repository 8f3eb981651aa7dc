// Load/store queue of one side

module fdsp_lsq
  import fdsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,
    fdsp_lsq_if.lsq lsq,
    fdsp_dmem_if.master mem,
    fdsp_wport_if.src wp_ld,
    output logic stall_req
);

  localparam int unsigned PORT_BYTES = 8;
  localparam int unsigned OFFSET_W = 3;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned RQ_DEPTH = 8;
  localparam int unsigned RQ_PTR_W = 3;
  localparam int unsigned RQ_COUNT_W = 4;

  typedef struct packed {
    logic store;
    mem_type_e mem_type;
    logic [31:0] addr;
    logic [31:3] block_mask;
    logic [PORT_BYTES-1:0] high_be;
    logic [WORD_W-1:0] high_wdata;
    logic [4:0] dst;
  } access_t;

  typedef struct packed {
    mem_type_e mem_type;
    logic [OFFSET_W-1:0] offset;
    logic split;
    logic [4:0] dst;
  } load_t;

  // Access leaving E1
  logic [OFFSET_W-1:0] in_offset;
  logic [PORT_BYTES-1:0] in_size_mask;
  logic [2*PORT_BYTES-1:0] in_be;
  logic [2*WORD_W-1:0] in_wdata;

  // E2 access
  logic e2_valid;
  access_t e2;
  logic [OFFSET_W-1:0] e2_offset;
  logic [31:3] next_word;
  logic e2_split;
  logic e2_busy;

  // Data port, driven straight from the E2 port registers
  logic e2_req;
  logic e2_on_second;
  logic e2_we;
  logic [31:3] e2_word_addr;
  logic [PORT_BYTES-1:0] e2_be;
  logic [WORD_W-1:0] e2_wdata;
  logic gnt;
  logic granted;
  logic step_second;
  logic rvalid;

  // Loads in E3 to E5
  logic e3_valid;
  logic e4_valid;
  logic e5_valid;
  load_t e3;
  load_t e4;
  load_t e5;
  logic [1:0] e5_words;
  logic e5_wait;

  // Return queue, two words for each load in E2 to E5
  logic [WORD_W-1:0] rq_data[RQ_DEPTH];
  logic [RQ_PTR_W-1:0] rq_head;
  logic [RQ_PTR_W-1:0] rq_tail;
  logic [RQ_COUNT_W-1:0] rq_count;
  logic rq_push;
  logic [1:0] rq_pop;

  // Load result
  logic [2*WORD_W-1:0] merged;
  logic [WORD_W-1:0] aligned;
  logic [WORD_W-1:0] extended;
  logic result_valid;
  logic [4:0] result_reg;
  width_e result_width;
  logic [WORD_W-1:0] result_data;

  // Place the bytes of the new access on the port lanes
  assign in_offset = lsq.addr[OFFSET_W-1:0];

  always_comb begin
    case (lsq.mem_type)
      LD_B, LD_BU: in_size_mask = 8'h01;
      LD_H, LD_HU: in_size_mask = 8'h03;
      LD_W, LD_NW: in_size_mask = 8'h0F;
      default: in_size_mask = 8'hFF;
    endcase
  end

  assign in_be = {{PORT_BYTES{1'b0}}, in_size_mask} << in_offset;
  assign in_wdata = {{WORD_W{1'b0}}, lsq.wdata} << {in_offset, 3'b000};

  // Accept a committed access into E2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e2_valid <= 1'b0;
    end else if (!stall) begin
      e2_valid <= lsq.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && lsq.valid) begin
      e2.store <= lsq.store;
      e2.mem_type <= lsq.mem_type;
      e2.addr <= lsq.addr;
      e2.block_mask <= lsq.block_mask;
      e2.high_be <= in_be[2*PORT_BYTES-1:PORT_BYTES];
      e2.high_wdata <= in_wdata[2*WORD_W-1:WORD_W];
      e2.dst <= lsq.dst;
    end
  end

  assign e2_offset = e2.addr[OFFSET_W-1:0];
  assign e2_split  = e2.high_be != '0;

  // Step to the next word, or back to the block start past a circular block end
  assign next_word = (e2.addr[31:3] & ~e2.block_mask) | ((e2.addr[31:3] + 1'b1) & e2.block_mask);

  // Load the port registers with the first transfer of the new access in an issue cycle, and
  // with the second transfer of a split access once its first is granted. A grant in a cycle
  // that stalls for another reason drops the request, so it is neither repeated nor lost.
  assign gnt = mem.gnt;
  assign granted = e2_req && gnt;
  assign step_second = granted && !e2_on_second && e2_split;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e2_req <= 1'b0;
      e2_on_second <= 1'b0;
    end else if (!stall) begin
      e2_req <= lsq.valid;
      e2_on_second <= 1'b0;
    end else begin
      e2_req <= e2_req && (!gnt || step_second);
      e2_on_second <= e2_on_second || step_second;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && lsq.valid) begin
      e2_we <= lsq.store;
      e2_word_addr <= lsq.addr[31:3];
      e2_be <= in_be[PORT_BYTES-1:0];
      e2_wdata <= in_wdata[WORD_W-1:0];
    end else if (step_second) begin
      e2_word_addr <= next_word;
      e2_be <= e2.high_be;
      e2_wdata <= e2.high_wdata;
    end
  end

  assign mem.req = e2_req;
  assign mem.we = e2_we;
  assign mem.addr = e2_word_addr;
  assign mem.be = e2_be;
  assign mem.wdata = e2_wdata;
  assign rvalid = mem.rvalid;

  // Stall until the last transfer of the E2 access is granted
  assign e2_busy = e2_req && (!gnt || step_second);

  // Carry loads through E3 to E5
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e3_valid <= 1'b0;
      e4_valid <= 1'b0;
      e5_valid <= 1'b0;
    end else if (!stall) begin
      e3_valid <= e2_valid && !e2.store;
      e4_valid <= e3_valid;
      e5_valid <= e4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      e3.mem_type <= e2.mem_type;
      e3.offset <= e2_offset;
      e3.split <= e2_split;
      e3.dst <= e2.dst;
      e4 <= e3;
      e5 <= e4;
    end
  end

  // Capture returned words in request order
  assign rq_push  = rvalid;
  assign e5_words = e5.split ? 2'd2 : 2'd1;
  assign rq_pop   = (!stall && e5_valid) ? e5_words : 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_head  <= '0;
      rq_tail  <= '0;
      rq_count <= '0;
    end else begin
      rq_head  <= rq_head + RQ_PTR_W'(rq_pop);
      rq_tail  <= rq_tail + RQ_PTR_W'(rq_push);
      rq_count <= rq_count + RQ_COUNT_W'(rq_push) - RQ_COUNT_W'(rq_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rq_push) begin
      rq_data[rq_tail] <= mem.rdata;
    end
  end

  // Wait in E5 until every word of the load has returned. Only words already in
  // the queue count, so rdata stays out of the stall path and a word arriving in
  // E5 is used one cycle later.
  assign e5_wait = e5_valid && (rq_count < RQ_COUNT_W'(e5_words));
  assign stall_req = e2_busy || e5_wait;

  // Rotate, merge and extend the load data
  assign merged = {rq_data[rq_head+1'b1], rq_data[rq_head]};
  assign aligned = WORD_W'(merged >> {e5.offset, 3'b000});

  always_comb begin
    case (e5.mem_type)
      LD_B: extended = {{(WORD_W - XLEN) {1'b0}}, {(XLEN - 8) {aligned[7]}}, aligned[7:0]};
      LD_BU: extended = {{(WORD_W - 8) {1'b0}}, aligned[7:0]};
      LD_H: extended = {{(WORD_W - XLEN) {1'b0}}, {(XLEN - 16) {aligned[15]}}, aligned[15:0]};
      LD_HU: extended = {{(WORD_W - 16) {1'b0}}, aligned[15:0]};
      LD_W, LD_NW: extended = {{(WORD_W - XLEN) {1'b0}}, aligned[XLEN-1:0]};
      default: extended = aligned;
    endcase
  end

  // Register the load result at the end of E5
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else if (!stall) begin
      result_valid <= e5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && e5_valid) begin
      result_reg   <= e5.dst;
      result_width <= (e5.mem_type == LD_DW || e5.mem_type == LD_NDW) ? W64 : W32;
      result_data  <= extended;
    end
  end

  assign wp_ld.res.valid = result_valid;
  assign wp_ld.res.reg_num = result_reg;
  assign wp_ld.res.width = result_width;
  assign wp_ld.res.data = {{(128 - WORD_W) {1'b0}}, result_data};

endmodule
