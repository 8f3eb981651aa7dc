// Controller ordering core harness

module fdsp_l1d_core_formal
  import fdsp_l1d_pkg::*;
#(
    parameter int unsigned BOUND = 7,
    parameter bit CHECK_USERS = 1'b1,
    parameter bit CHECK_ONCE = 1'b1,
    parameter bit CHECK_ORDER = 1'b1,
    parameter bit CHECK_AGE = 1'b1,
    parameter bit CHECK_BOUND = 1'b1,
    parameter bit COVER = 1'b0,
    parameter bit COVER_EXTERNAL = 1'b0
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

    // Miss unit and register choices
    input logic op_done,
    input logic op_return,
    input logic [15:0] return_value,
    input logic drain,
    input logic [BANKS-1:0] line_read,
    input logic [PORTS-1:0][15:0] reg_value
);

  localparam int unsigned PLACES = 8;
  localparam int unsigned WATCH_PLACES = 4;
  localparam int unsigned SEQ_BITS = 4;

  // The same doublewords as the whole-controller harness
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

  fdsp_l1d_cfg_if cfg ();
  fdsp_l1d_seq_if seq ();
  fdsp_l1d_line_if line ();
  fdsp_l1d_tag_seq_if tag_seq ();
  fdsp_l1d_bank_if bank ();
  fdsp_l1d_sched_if #(.SEQ_BITS(SEQ_BITS)) sched_a ();
  fdsp_l1d_sched_if #(.SEQ_BITS(SEQ_BITS)) sched_b ();
  fdsp_l1d_tag_port_if #(.SEQ_BITS(SEQ_BITS)) tag_a ();
  fdsp_l1d_tag_port_if #(.SEQ_BITS(SEQ_BITS)) tag_b ();
  fdsp_l1d_mpu_if mpu_a ();
  fdsp_l1d_mpu_if mpu_b ();
  fdsp_l1d_reg_if reg_a ();
  fdsp_l1d_reg_if reg_b ();
  fdsp_l1d_fault_if fault_a ();
  fdsp_l1d_fault_if fault_b ();

  logic [PORTS-1:0] gnt;
  logic [PORTS-1:0][31:3] addr;
  logic [PORTS-1:0][63:0] wdata;
  logic [PORTS-1:0] rvalid;
  logic [PORTS-1:0][63:0] rdata;
  logic stall;
  logic [PORTS-1:0] pick;
  logic [31:3] watch_addr;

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

  // Miss unit model
  logic running;
  logic returned;
  logic pushed;
  logic load_op;
  logic [2:0] queued;
  logic store_push;

  function automatic logic [63:0] spread(logic [15:0] bits);
    logic [63:0] word;
    for (int i = 0; i < 8; i++) word[8*i+:8] = {6'd0, bits[2*i+:2]};
    return word;
  endfunction

  fdsp_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Drive the port requests from the places and the free data bits
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      addr[p] = PLACE_ADDR[place[p]];
      wdata[p] = spread(value[p]);
      wdata[p][63] = mark[p];
    end
  end

  assign watch_addr = PLACE_ADDR[watch_place];

  // Units of the ordering core, wired as in fdsp_l1d
  fdsp_l1d_port #(
      .PORT_ID (1'b0),
      .SEQ_BITS(SEQ_BITS)
  ) u_port_a (
      .clk(clk),
      .rst_n(rst_n),
      .req(req[0]),
      .gnt(gnt[0]),
      .we(we[0]),
      .addr(addr[0]),
      .be(be[0]),
      .wdata(wdata[0]),
      .rvalid(rvalid[0]),
      .rdata(rdata[0]),
      .cfg(cfg),
      .sched(sched_a),
      .bank(bank),
      .tag(tag_a),
      .mpu(mpu_a),
      .regs(reg_a),
      .fault(fault_a)
  );

  fdsp_l1d_port #(
      .PORT_ID (1'b1),
      .SEQ_BITS(SEQ_BITS)
  ) u_port_b (
      .clk(clk),
      .rst_n(rst_n),
      .req(req[1]),
      .gnt(gnt[1]),
      .we(we[1]),
      .addr(addr[1]),
      .be(be[1]),
      .wdata(wdata[1]),
      .rvalid(rvalid[1]),
      .rdata(rdata[1]),
      .cfg(cfg),
      .sched(sched_b),
      .bank(bank),
      .tag(tag_b),
      .mpu(mpu_b),
      .regs(reg_b),
      .fault(fault_b)
  );

  fdsp_l1d_bank_arb #(
      .SEQ_BITS(SEQ_BITS)
  ) u_bank_arb (
      .clk(clk),
      .rst_n(rst_n),
      .sched_a(sched_a),
      .sched_b(sched_b),
      .bank(bank),
      .seq(seq),
      .cfg(cfg),
      .stall(stall)
  );

  fdsp_l1d_data u_data (
      .clk (clk),
      .bank(bank),
      .line(line)
  );

  fdsp_l1d_tags #(
      .SEQ_BITS(SEQ_BITS)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .port_a(tag_a),
      .port_b(tag_b),
      .seq(tag_seq)
  );

  fdsp_l1d_mpu u_mpu_a (
      .cfg  (cfg),
      .check(mpu_a)
  );

  fdsp_l1d_mpu u_mpu_b (
      .cfg  (cfg),
      .check(mpu_b)
  );

  // Hold the registers at their reset values: no cache, no region, read and write allowed
  assign cfg.size_code = SIZE_0K;
  assign cfg.attr = '0;
  assign cfg.regions = '0;
  assign cfg.default_read = 1'b1;
  assign cfg.default_write = 1'b1;
  assign cfg.maint_addr = '0;
  assign cfg.maint_count = '0;
  assign reg_a.rdata = spread(reg_value[0]);
  assign reg_b.rdata = spread(reg_value[1]);

  // Run blocking operations for a free time. A load returns its data once, before or as the
  // operation completes, and a store that found the buffer full takes an entry when one is free.
  assign load_op = seq.kind == BLK_LOAD_MISS || seq.kind == BLK_LOAD_UNCACHED;
  assign store_push = running && seq.kind == BLK_STORE_FULL && !pushed &&
      queued != 3'(WBUF_ENTRIES);
  assign seq.ret_valid = running && load_op && !returned && op_return;
  assign seq.ret_port = seq.port;
  assign seq.ret_data = spread(return_value);
  assign seq.done = running && op_done && (!load_op || returned) &&
      (seq.kind != BLK_STORE_FULL || pushed);
  assign seq.wbuf_free = 3'(WBUF_ENTRIES) - queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      returned <= 1'b0;
      pushed <= 1'b0;
    end else if (seq.start) begin
      running <= 1'b1;
      returned <= 1'b0;
      pushed <= 1'b0;
    end else if (running) begin
      if (seq.done) running <= 1'b0;
      if (seq.ret_valid) returned <= 1'b1;
      if (store_push) pushed <= 1'b1;
    end
  end

  // Count write buffer entries, which drain at a free rate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      queued <= queued + 3'(seq.post_valid[0]) + 3'(seq.post_valid[1]) + 3'(store_push) -
          3'(drain && queued != '0);
    end
  end

  // Let the miss unit read banks while an operation runs, as a fill or victim would
  assign line.en = running ? line_read : '0;
  assign line.we = 1'b0;
  assign line.row = '0;
  assign line.wdata = '0;

  fdsp_l1d_order_checker #(
      .MARKED(1'b1),
      .ONCE(1'b1),
      .LATCH_WATCH(1'b0),
      .BOUND(BOUND),
      .CHECK_USERS(CHECK_USERS),
      .CHECK_ONCE(CHECK_ONCE),
      .CHECK_ORDER(CHECK_ORDER),
      .CHECK_RESPONSE(1'b0),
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
      .stall(stall),
      .win(u_bank_arb.win),
      .line_en(line.en),
      .port_en(bank.en),
      .bank_write(bank.en & bank.we),
      .bank_lanes(bank.lanes),
      .bank_wdata(bank.wdata),
      .post_valid(seq.post_valid),
      .post_addr(seq.post_addr),
      .post_be(seq.post_be),
      .post_wdata(seq.post_wdata),
      .push_valid(store_push),
      .push_addr(seq.addr),
      .push_be(seq.be),
      .push_wdata(seq.wdata),
      .reg_write({reg_b.valid && reg_b.we, reg_a.valid && reg_a.we}),
      .reg_wdata({reg_b.wdata, reg_a.wdata}),
      .fault_store({fault_b.valid && fault_b.store, fault_a.valid && fault_a.store}),
      .fault_wdata({sched_b.m1_wdata, sched_a.m1_wdata}),
      .fault_load({fault_b.valid && !fault_b.store, fault_a.valid && !fault_a.store}),
      .fault_addr({fault_b.addr, fault_a.addr})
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

  watch_in_sram :
  assume property (@(posedge clk) watch_place < 3'(WATCH_PLACES));

  // Hold a request with its fields until it is granted, as the cluster does
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    request_held :
    assume property (@(posedge clk) !started || !rst_n || !req_q[p] || gnt_q[p] ||
        req[p] && we[p] == we_q[p] && place[p] == place_q[p] && be[p] == be_q[p] &&
        value[p] == value_q[p] && mark[p] == mark_q[p]);

    // Mark the tracked store alone with bit 63 of its data
    store_marked :
    assume property (@(posedge clk) !(req[p] && gnt[p] && we[p]) || mark[p] == pick[p]);
  end

endmodule
