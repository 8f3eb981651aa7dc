// L1 data memory controller testbench

module fdsp_l1d_tb;
  import fdsp_l1d_pkg::*;
  import fdsp_l1d_ref_pkg::*;
  import fdsp_tb_pkg::*;

  localparam int RESET_CYCLES = 5;
  localparam int REPORT_LIMIT = 20;
  localparam int DRAIN_LIMIT = 20000;

  // A load must return in M2 when no access was granted in this many cycles before it and both
  // grants stayed high. A port keeps its grant low while it holds an access, so nothing older can
  // claim the load's edge or cancel it then.
  localparam int QUIET_CYCLES = 2;

  // External regions of the tests: cacheable when its attribute bit is set, and never cacheable
  localparam logic [7:0] CACHED_REGION = 8'h80;
  localparam logic [7:0] SECOND_REGION = 8'h81;
  localparam logic [7:0] UNCACHED_REGION = 8'h40;

  logic         clk;
  logic         rst_n;

  logic         da_req;
  logic         da_gnt;
  logic         da_we;
  logic [ 31:3] da_addr;
  logic [  7:0] da_be;
  logic [ 63:0] da_wdata;
  logic         da_rvalid;
  logic [ 63:0] da_rdata;
  logic         db_req;
  logic         db_gnt;
  logic         db_we;
  logic [ 31:3] db_addr;
  logic [  7:0] db_be;
  logic [ 63:0] db_wdata;
  logic         db_rvalid;
  logic [ 63:0] db_rdata;
  logic         l1d_stall;

  logic         sm_req_valid;
  logic         sm_req_ready;
  logic [  1:0] sm_req_kind;
  logic [ 31:3] sm_req_addr;
  logic         sm_req_last;
  logic [127:0] sm_req_wdata;
  logic [ 15:0] sm_req_wstrb;
  logic         sm_rsp_valid;
  logic         sm_rsp_ready;
  logic [127:0] sm_rsp_data;
  logic         sm_rsp_last;
  logic         sm_rsp_err;
  logic         l1d_fault;

  fdsp_l1d u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .da_req(da_req),
      .da_gnt(da_gnt),
      .da_we(da_we),
      .da_addr(da_addr),
      .da_be(da_be),
      .da_wdata(da_wdata),
      .da_rvalid(da_rvalid),
      .da_rdata(da_rdata),
      .db_req(db_req),
      .db_gnt(db_gnt),
      .db_we(db_we),
      .db_addr(db_addr),
      .db_be(db_be),
      .db_wdata(db_wdata),
      .db_rvalid(db_rvalid),
      .db_rdata(db_rdata),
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

  fdsp_l1d_port_driver #(
      .PORT(PORT_A)
  ) u_port_a (
      .clk(clk),
      .rst_n(rst_n),
      .req(da_req),
      .gnt(da_gnt),
      .we(da_we),
      .addr(da_addr),
      .be(da_be),
      .wdata(da_wdata)
  );

  fdsp_l1d_port_driver #(
      .PORT(PORT_B)
  ) u_port_b (
      .clk(clk),
      .rst_n(rst_n),
      .req(db_req),
      .gnt(db_gnt),
      .we(db_we),
      .addr(db_addr),
      .be(db_be),
      .wdata(db_wdata)
  );

  fdsp_l1d_shm_model u_shm (
      .clk(clk),
      .rst_n(rst_n),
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
      .sm_rsp_err(sm_rsp_err)
  );

  // Clock of 2.5 ns
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  fdsp_l1d_ref model;
  fdsp_rng rng;
  string test_name;
  int unsigned seed;
  longint max_cycles = 200000;
  longint cycle = 0;
  int errors = 0;
  int data_errors = 0;
  longint unsigned load_checks = 0;
  longint unsigned request_checks = 0;
  longint unsigned other_checks = 0;
  longint unsigned fast_loads = 0;
  longint unsigned slow_loads = 0;
  longint unsigned stall_cycles = 0;
  longint unsigned resets = 0;
  longint unsigned prompt_checks = 0;
  longint busy_cycle = 0;

  load_expect_t expected[PORTS][$];
  access_t recent_sram_stores[$];
  longint stall_start = -100;
  longint last_stall = -100;
  bit previous_rst_n = 1'b0;
  bit released = 1'b0;
  int high_edges = 0;
  bit trace = 1'b0;

  function automatic string port_name(int port);
    return port == PORT_A ? "A" : "B";
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $error("%s: cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic string cell_text(cell_t slot);
    string text;
    text = "";
    for (int index = 7; index >= 0; index--) begin
      if (!slot.known[index]) text = {text, "--"};
      else text = {text, $sformatf("%h", slot.value[8*index+:8])};
    end
    if (slot.has_alt != 0 && slot.whole)
      text = {text, $sformatf(" (or %h as a whole)",
                              (slot.value & ~byte_mask(slot.has_alt)) | (slot.alt & byte_mask(slot.has_alt)))};
    else if (slot.has_alt != 0)
      text = {text, $sformatf(" (or %h in bytes %b)", slot.alt, slot.has_alt)};
    return text;
  endfunction

  // Load data against its expectation
  function automatic void check_load(int port, logic [63:0] data);
    load_expect_t expect_entry;
    if (expected[port].size() == 0) begin
      data_errors++;
      fail($sformatf("port %s load data %h without an outstanding load", port_name(port), data));
      return;
    end
    expect_entry = expected[port].pop_front();
    load_checks++;
    if (trace) $display("trace %0d: port %s data %h for %h", cycle, port_name(port), data, {expect_entry.addr, 3'b0});
    if (cycle - expect_entry.cycle <= 2) fast_loads++;
    else slow_loads++;
    if (expect_entry.due != 0 && cycle != expect_entry.due)
      fail($sformatf("port %s %s at %h granted in cycle %0d returned in cycle %0d, due in %0d",
                     port_name(port), expect_entry.what, {expect_entry.addr, 3'b0},
                     expect_entry.cycle, cycle, expect_entry.due));
    if (!cell_matches(expect_entry.data, data, 8'hFF)) begin
      data_errors++;
      fail($sformatf("port %s %s at %h granted in cycle %0d: expected %s, seen %h",
                     port_name(port), expect_entry.what, {expect_entry.addr, 3'b0},
                     expect_entry.cycle, cell_text(expect_entry.data), data));
    end
  endfunction

  function automatic string describe(access_t access);
    if (in_ram_window(access.addr)) return "SRAM load";
    if (in_reg_window(access.addr)) return "register read";
    return "external load";
  endfunction

  // Shared-memory request against the prediction
  function automatic bit request_matches(sm_request_t want, sm_request_t seen);
    if (want.kind != seen.kind || want.addr != seen.addr || want.strobe != seen.strobe) return 1'b0;
    for (int dword = 0; dword < LINE_DWORDS; dword++) begin
      cell_t slot;
      slot = known_cell(want.data[64*dword+:64]);
      slot.has_alt = want.has_alt[8*dword+:8];
      slot.alt = want.alt[64*dword+:64];
      if (!cell_matches(slot, seen.data[64*dword+:64], want.strobe[8*dword+:8])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string request_text(sm_request_t request);
    string text;
    text = $sformatf("%s at %h", request.kind.name(), {request.addr, 3'b0});
    if (request.kind == SM_WRITE_DWORD)
      text = {text, $sformatf(" strobes %h data %h", request.strobe[15:0], request.data[127:0])};
    if (request.kind == SM_WRITE_LINE) text = {text, $sformatf(" data %h", request.data)};
    if (request.what != "") text = {text, " (", request.what, ")"};
    return text;
  endfunction

  function automatic void check_request(sm_request_t seen);
    sm_request_t want;
    request_checks++;
    if (model.predicted.size() == 0) begin
      data_errors++;
      fail($sformatf("shared-memory request not predicted: %s", request_text(seen)));
      return;
    end
    want = model.predicted.pop_front();
    if (trace) $display("trace %0d: request %s", cycle, request_text(seen));
    if (!request_matches(want, seen) || want.err != seen.err) data_errors++;
    if (!request_matches(want, seen))
      fail($sformatf("shared-memory request %s, expected %s predicted in cycle %0d",
                     request_text(seen), request_text(want), want.cycle));
    else if (want.err != seen.err)
      fail($sformatf("shared-memory request %s answered with error %b, planned %b",
                     request_text(seen), seen.err, want.err));
  endfunction

  // Reset of the controller as the model sees it. SRAM stores granted in the last cycles, or since
  // shortly before the stall in progress, may not have written.
  function automatic void model_reset();
    longint cutoff;
    cutoff = cycle - 8;
    if (last_stall >= cycle - 8 && stall_start - 4 < cutoff) cutoff = stall_start - 4;
    foreach (recent_sram_stores[index])
      if (recent_sram_stores[index].cycle >= cutoff) model.forget_store(recent_sram_stores[index]);
    recent_sram_stores.delete();
    while (u_shm.seen.size() > 0) void'(u_shm.seen.pop_front());
    u_shm.finished.delete();
    model.controller_reset(u_shm.contents);
    u_shm.epoch = model.epoch;
    for (int port = 0; port < PORTS; port++) expected[port].delete();
  endfunction

`ifdef FDSP_NETLIST
  // Count cycles with an unknown control output once reset has been released
  // A netlist has no internal names, so the checkers are not bound, and the shared-memory
  // handshakes are checked here beside the outputs that the port checks already watch.
  int unknown_outputs = 0;
  always @(posedge clk) begin
    if (released && rst_n === 1'b1 && $isunknown({da_gnt, db_gnt, l1d_stall, da_rvalid, db_rvalid,
                                                   sm_req_valid, sm_rsp_ready, l1d_fault})) begin
      unknown_outputs++;
      if (unknown_outputs <= REPORT_LIMIT)
        $error("%s: unknown control output at cycle %0d: grants %b%b stall %b rvalid %b%b sm_req_valid %b sm_rsp_ready %b fault %b",
               test_name, cycle, da_gnt, db_gnt, l1d_stall, da_rvalid, db_rvalid, sm_req_valid,
               sm_rsp_ready, l1d_fault);
    end
  end
`endif

  // Observe the ports at every edge
  always @(posedge clk) begin
    access_t granted[$];
    longint due;
    granted.delete();
    cycle++;
    model.now = cycle;
    if (!rst_n) begin
      if (previous_rst_n) begin
        // Requests seen before the edge still count
        while (u_shm.seen.size() > 0) check_request(u_shm.seen.pop_front());
        model_reset();
        resets++;
      end else if (released && (da_gnt !== 1'b0 || db_gnt !== 1'b0 || l1d_stall !== 1'b0 ||
                                l1d_fault !== 1'b0)) begin
        fail($sformatf("grants %b%b, stall %b, fault %b during reset", da_gnt, db_gnt, l1d_stall,
                       l1d_fault));
      end
    end else begin
      released = 1'b1;
      high_edges = previous_rst_n ? high_edges + 1 : 1;

      // Both grants high in the cycle after the first edge out of reset
      if (high_edges == 2 && (da_gnt !== 1'b1 || db_gnt !== 1'b1))
        fail($sformatf("grants %b%b in the cycle after the first edge out of reset", da_gnt, db_gnt));

      // Outputs known and grants low in stall cycles
      if (previous_rst_n && $isunknown(
              {da_gnt, db_gnt, l1d_stall, da_rvalid, db_rvalid, l1d_fault}
          ))
        fail($sformatf("unknown output: grants %b%b stall %b rvalid %b%b fault %b", da_gnt,
                       db_gnt, l1d_stall, da_rvalid, db_rvalid, l1d_fault));
      if (l1d_stall === 1'b1 && (da_gnt === 1'b1 || db_gnt === 1'b1))
        fail($sformatf("grants %b%b while l1d_stall is high", da_gnt, db_gnt));
      if (l1d_stall === 1'b1) begin
        if (cycle - last_stall > 1) stall_start = cycle;
        last_stall = cycle;
        stall_cycles++;
      end

      // Load data, oldest first
      for (int port = 0; port < PORTS; port++) begin
        if (expected[port].size() > 0 && expected[port][0].due == cycle &&
            (port == PORT_A ? da_rvalid : db_rvalid) !== 1'b1)
          fail($sformatf("port %s %s at %h granted in cycle %0d has no data in cycle %0d",
                         port_name(port), expected[port][0].what, {expected[port][0].addr, 3'b0},
                         expected[port][0].cycle, cycle));
      end
      if (da_rvalid === 1'b1) check_load(PORT_A, da_rdata);
      if (db_rvalid === 1'b1) check_load(PORT_B, db_rdata);

      // Grants in grant order, A before B
      if (da_req && da_gnt === 1'b1)
        granted.push_back('{PORT_A, da_we, da_addr, da_be, da_wdata, cycle});
      if (db_req && db_gnt === 1'b1)
        granted.push_back('{PORT_B, db_we, db_addr, db_be, db_wdata, cycle});
      if (trace)
        foreach (granted[index])
          $display("trace %0d: port %s %s %h be %h data %h", cycle, port_name(granted[index].port),
                   granted[index].we ? "store" : "load", {granted[index].addr, 3'b0},
                   granted[index].be, granted[index].wdata);

      // Fix the return of the oldest load after a quiet spell
      due = 0;
      if (granted.size() > 0 && !granted[0].we && cycle - busy_cycle > QUIET_CYCLES &&
          l1d_stall === 1'b0 && da_gnt === 1'b1 && db_gnt === 1'b1 &&
          expected[PORT_A].size() == 0 && expected[PORT_B].size() == 0 &&
          model.prompt_load(granted[0])) begin
        due = cycle + 2;
        prompt_checks++;
      end

      if (granted.size() == 2) begin
        cell_t result_a;
        cell_t result_b;
        model.apply_pair(granted[0], granted[1], result_a, result_b);
        if (!granted[0].we)
          expected[PORT_A].push_back('{PORT_A, granted[0].addr, cycle, result_a,
                                       describe(granted[0]), due});
        if (!granted[1].we)
          expected[PORT_B].push_back('{PORT_B, granted[1].addr, cycle, result_b,
                                       describe(granted[1]), 0});
      end else if (granted.size() == 1) begin
        cell_t result;
        result = model.apply(granted[0]);
        if (!granted[0].we)
          expected[granted[0].port].push_back('{granted[0].port, granted[0].addr, cycle, result,
                                                describe(granted[0]), due});
      end
      foreach (granted[index]) begin
        if (granted[index].we && in_ram_window(granted[index].addr))
          recent_sram_stores.push_back(granted[index]);
      end
      while (recent_sram_stores.size() > 64) void'(recent_sram_stores.pop_front());

      // Shared-memory requests and responses
      while (u_shm.seen.size() > 0) check_request(u_shm.seen.pop_front());
      while (u_shm.finished.size() > 0) begin
        void'(u_shm.finished.pop_front());
        model.response_seen(cycle);
      end
      if (granted.size() > 0 || l1d_stall !== 1'b0 || da_gnt !== 1'b1 || db_gnt !== 1'b1)
        busy_cycle = cycle;
    end
    if (!rst_n) busy_cycle = cycle;
    previous_rst_n = rst_n;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      fail($sformatf("watchdog: test not finished after %0d cycles", max_cycles));
      finish_test();
    end
  end

  // Test interface

  // Queue one access on a port, waiting while its queue is long
  task automatic access(int port, bit store, logic [31:0] byte_addr, logic [7:0] be,
                        logic [63:0] data);
    while ((port == PORT_A ? u_port_a.queue.size() : u_port_b.queue.size()) >= 4) @(negedge clk);
    if (port == PORT_A) u_port_a.push(store, byte_addr[31:3], be, data);
    else u_port_b.push(store, byte_addr[31:3], be, data);
  endtask

  task automatic load(int port, logic [31:0] byte_addr, logic [7:0] be = 8'hFF);
    access(port, 1'b0, byte_addr, be, '0);
  endtask

  task automatic store(int port, logic [31:0] byte_addr, logic [63:0] data, logic [7:0] be = 8'hFF);
    access(port, 1'b1, byte_addr, be, data);
  endtask

  // Registers are 32 bits, two to a doubleword
  task automatic reg_write(int port, logic [11:0] offset, logic [31:0] value);
    store(port, REG_BASE + {20'b0, offset[11:3], 3'b0}, {2{value}}, offset[2] ? 8'hF0 : 8'h0F);
  endtask

  task automatic reg_read(int port, logic [11:0] offset);
    load(port, REG_BASE + {20'b0, offset[11:3], 3'b0}, offset[2] ? 8'hF0 : 8'h0F);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Wait until both ports have no access left to request
  task automatic wait_ports();
    while (!u_port_a.idle() || !u_port_b.idle()) @(negedge clk);
  endtask

  // Wait until every access has finished, every predicted request has been answered and the
  // stall is over
  task automatic drain();
    longint start;
    int quiet;
    start = cycle;
    quiet = 0;
    wait_ports();
    while (quiet < 8) begin
      @(negedge clk);
      if (expected[PORT_A].size() == 0 && expected[PORT_B].size() == 0 &&
          model.predicted.size() == 0 && u_shm.outstanding == 0 && l1d_stall === 1'b0)
        quiet++;
      else quiet = 0;
      if (cycle - start > DRAIN_LIMIT) begin
        fail($sformatf(
             "drain: after %0d cycles %0d and %0d loads unanswered, %0d requests predicted but not seen, %0d outstanding, stall %b",
             DRAIN_LIMIT, expected[PORT_A].size(), expected[PORT_B].size(),
             model.predicted.size(), u_shm.outstanding, l1d_stall));
        if (model.predicted.size() > 0)
          fail($sformatf("drain: next predicted request %s", request_text(model.predicted[0])));
        finish_test();
      end
    end

    // Fault line against the record
    if (!model.record_unknown) begin
      other_checks++;
      if (l1d_fault !== model.fault_valid)
        fail($sformatf("l1d_fault is %b with the fault record %s", l1d_fault,
                       model.fault_valid ? "holding a fault" : "empty"));
    end
  endtask

  task automatic reset_dut(int cycles);
    wait_ports();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    $display("[%s] reset for %0d cycles at cycle %0d", test_name, cycles, cycle);
  endtask

  // Reset in traffic: the ports keep nothing queued across it
  task automatic reset_now(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    $display("[%s] reset in traffic for %0d cycles at cycle %0d", test_name, cycles, cycle);
  endtask

  task automatic set_port_rates(int rate_a, int rate_b);
    u_port_a.rate_percent = rate_a;
    u_port_b.rate_percent = rate_b;
  endtask

  task automatic set_memory(int ready_percent, int max_delay, int max_beat_gap);
    u_shm.ready_percent = ready_percent;
    u_shm.max_delay = max_delay;
    u_shm.max_beat_gap = max_beat_gap;
  endtask

  // Change the error rates under traffic. Both models count requests from reset, so the new rates
  // apply to the same requests in each.
  task automatic change_errors(int read_percent, int write_percent);
    u_shm.change_rates(model.ordinal, read_percent, write_percent);
    model.read_error_percent = read_percent;
    model.write_error_percent = write_percent;
  endtask

  task automatic set_errors(int read_percent, int write_percent);
    drain();
    change_errors(read_percent, write_percent);
  endtask

  task automatic set_size(int port, logic [2:0] code);
    reg_write(port, REG_SIZE, {29'b0, code});
  endtask

  task automatic set_attr(int port, logic [7:0] region, bit cacheable);
    logic [31:0] value;

    // Read the model's value once every earlier write has been granted
    wait_ports();
    value = model.attr[region[7:5]];
    value[region[4:0]] = cacheable;
    reg_write(port, REG_ATTR0 + {5'b0, region[7:5], 2'b0}, value);
  endtask

  task automatic set_region(int port, int index, logic [31:0] first, logic [31:0] last, bit enable,
                            bit read, bit write);
    reg_write(port, REG_REGION0 + 12'(8 * index) + 12'd4, last);
    reg_write(port, REG_REGION0 + 12'(8 * index), {first[31:12], 9'b0, write, read, enable});
  endtask

  task automatic maintain(int port, logic [2:0] command, logic [31:0] start = '0, int words = 0);
    if (command[CMD_BLOCK_BIT]) begin
      reg_write(port, REG_MAINT_ADDR, start);
      reg_write(port, REG_MAINT_COUNT, 32'(words));
    end
    reg_write(port, REG_MAINT_CMD, {29'b0, command});
  endtask

  task automatic clear_faults(int port);
    reg_write(port, REG_FAULT_CLEAR, 32'h1);
  endtask

  task automatic read_faults(int port);
    load(port, REG_BASE + REG_FAULT_ADDR, 8'hFF);
  endtask

  // Addresses
  function automatic logic [31:0] sram_addr(int dword);
    return RAM_BASE + 32'(8 * dword);
  endfunction

  // External doubleword: lines of one set range, tags 32 KB apart so that they meet in a set at
  // every cache size
  function automatic logic [31:0] external_addr(logic [7:0] region, int tag_index, int line_index,
                                                int dword);
    return {region, 24'b0} + 32'(tag_index * 32'h8000 + line_index * 64 + dword * 8);
  endfunction

  function automatic logic [7:0] random_be();
    case (rng.range(0, 5))
      0: return 8'h0F << (4 * rng.range(0, 1));
      1: return 8'h01 << rng.range(0, 7);
      2: return 8'(rng.next()) | 8'h01;
      default: return 8'hFF;
    endcase
  endfunction

  // Random mix of accesses
  typedef struct {
    int sram_weight;
    int cached_weight;
    int uncached_weight;
    int register_weight;
    int above_weight;
    int store_percent;
    int sram_dwords;
    int tags;
    int lines;
    bit both_cached_regions;
  } mix_t;

  function automatic mix_t default_mix();
    mix_t mix;
    mix.sram_weight = 30;
    mix.cached_weight = 50;
    mix.uncached_weight = 10;
    mix.register_weight = 5;
    mix.above_weight = 0;
    mix.store_percent = 40;
    mix.sram_dwords = 64;
    mix.tags = 4;
    mix.lines = 8;
    mix.both_cached_regions = 1'b0;
    return mix;
  endfunction

  // Readable registers for random reads: size, default, maintenance, faults, attributes, regions
  function automatic logic [11:0] random_register();
    case (rng.range(0, 5))
      0: return REG_SIZE;
      1: return REG_MAINT_ADDR;
      2: return REG_FAULT_ADDR;
      3: return REG_ATTR0 + 12'(4 * rng.range(0, 7));
      4: return REG_REGION0 + 12'(4 * rng.range(0, 15));
      default: return 12'(8 * rng.range(16, 511));
    endcase
  endfunction

  task automatic random_access(mix_t mix);
    int port;
    int pick;
    bit store_access;
    logic [31:0] byte_addr;
    port = rng.range(0, 1);
    store_access = rng.chance(mix.store_percent);
    pick = rng.range(1, mix.sram_weight + mix.cached_weight + mix.uncached_weight +
                     mix.register_weight + mix.above_weight);
    if (pick <= mix.sram_weight) begin
      int limit;
      limit = model.sram_bytes() / 8;
      if (mix.sram_dwords < limit) limit = mix.sram_dwords;
      byte_addr = sram_addr(rng.range(0, limit - 1));
    end else if (pick <= mix.sram_weight + mix.cached_weight) begin
      logic [7:0] region;
      region = (mix.both_cached_regions && rng.chance(50)) ? SECOND_REGION : CACHED_REGION;
      byte_addr = external_addr(region, rng.range(0, mix.tags - 1), rng.range(0, mix.lines - 1),
                                rng.range(0, 7));
    end else if (pick <= mix.sram_weight + mix.cached_weight + mix.uncached_weight) begin
      byte_addr = external_addr(UNCACHED_REGION, rng.range(0, 1), rng.range(0, mix.lines - 1),
                                rng.range(0, 7));
    end else if (pick <= mix.sram_weight + mix.cached_weight + mix.uncached_weight +
                 mix.register_weight) begin
      reg_read(port, random_register());
      return;
    end else begin
      byte_addr = RAM_BASE + RAM_BYTES - 8 * rng.range(1, 64);
    end
    if (store_access) store(port, byte_addr, rng.next64(), random_be());
    else load(port, byte_addr, random_be());
  endtask

  task automatic random_traffic(int count, mix_t mix);
    repeat (count) random_access(mix);
  endtask

  // Write every dirty line back, so that the cache contents reach the request checks
  task automatic flush_and_drain(int port = PORT_A);
    wait_ports();
    if (model.sets != 0) maintain(port, 3'd1);
    drain();
  endtask

`include "fdsp_l1d_test_list.svh"

  task automatic finish_test();
    $display("[%s] %0d cycles, %0d stall cycles, %0d resets", test_name, cycle, stall_cycles, resets);
    $display("[%s] model: %s", test_name, model.summary());
    $display("[%s] shared memory: %0d requests, %0d failed, at most %0d outstanding", test_name,
             u_shm.requests, u_shm.failed, u_shm.max_outstanding_seen);
    $display("[%s] checks: %0d loads (%0d in two cycles, %0d later), %0d load returns timed, %0d shared-memory requests, %0d other",
             test_name, load_checks, fast_loads, slow_loads, prompt_checks, request_checks,
             other_checks);
    errors += u_shm.errors;
`ifdef FDSP_NETLIST
    $display("[%s] netlist run: %0d cycles with an unknown control output", test_name,
             unknown_outputs);
    if (!released) begin
      $error("%s: reset was never released", test_name);
      errors++;
    end
    errors += unknown_outputs;
`endif
    if (load_checks + request_checks == 0) begin
      $error("%s: no check ran", test_name);
      errors++;
    end
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors, %0d of them in load data or shared-memory requests",
                  test_name, seed, errors, data_errors);
    $finish;
  endtask

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    rng = new(seed);
    model = new();
    model.seed = seed;
    model.free_pairs = !$test$plusargs("STRICT_PAIRS");
    trace = $test$plusargs("L1D_TRACE");
    u_shm.configure(seed);
    u_port_a.configure(seed);
    u_port_b.configure(seed);
    $display("[%s] seed %0d", test_name, seed);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    run_test(test_name);
    flush_and_drain();
    finish_test();
  end

endmodule
