// Cluster and L1 data memory controller testbench

module fdsp_sys_tb;
  import fdsp_asm_pkg::*;
  import fdsp_tb_pkg::*;
  import fdsp_ref_pkg::*;
  import fdsp_tests_pkg::*;
  import fdsp_sys_tests_pkg::*;

  localparam int NUM_IRQ = 12;
  localparam logic [31:9] BOOT_ADDR = 23'h0;
  localparam int RESET_CYCLES = 5;
  localparam int DRAIN_CYCLES = 40;
  localparam int PORT_TIMEOUT = 20000;

  // l1d_fault shares INT15 with the interrupt source's line 11
  localparam int FAULT_LINE = 11;

  localparam bit [31:0] CACHED_BASE = 32'h8000_0000;
  localparam bit [31:0] UNCACHED_BASE = 32'h4000_0000;
  localparam bit [31:0] WINDOW_OFFSET = 32'h0000_3000;

  logic         clk;
  logic         rst_n;
  logic         cluster_rst_n;
  logic         cluster_hold;

  logic         pf_req_valid;
  logic         pf_req_ready;
  logic [ 31:5] pf_req_addr;
  logic         pf_rsp_valid;
  logic         pf_rsp_ready;
  logic [255:0] pf_rsp_data;

  // Data ports at the cluster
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

  // Data ports at the controller, which the testbench takes over before and after a program
  logic         ma_req;
  logic         ma_gnt;
  logic         ma_we;
  logic [ 31:3] ma_addr;
  logic [  7:0] ma_be;
  logic [ 63:0] ma_wdata;
  logic         ma_rvalid;
  logic [ 63:0] ma_rdata;
  logic         mb_req;
  logic         mb_gnt;
  logic         mb_we;
  logic [ 31:3] mb_addr;
  logic [  7:0] mb_be;
  logic [ 63:0] mb_wdata;
  logic         mb_rvalid;
  logic [ 63:0] mb_rdata;
  logic         l1d_stall;
  logic         l1d_fault;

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

  logic [NUM_IRQ-1:0] source_irq;
  logic [NUM_IRQ-1:0] irq;
  logic               nmi;

  // Testbench side of port A
  logic               tb_owns;
  logic               tb_req;
  logic               tb_we;
  logic [       31:3] tb_addr;
  logic [        7:0] tb_be;
  logic [       63:0] tb_wdata;

  assign cluster_rst_n = rst_n && !cluster_hold;
  assign irq = source_irq | (NUM_IRQ'(l1d_fault) << FAULT_LINE);

  assign ma_req   = tb_owns ? tb_req : da_req;
  assign ma_we    = tb_owns ? tb_we : da_we;
  assign ma_addr  = tb_owns ? tb_addr : da_addr;
  assign ma_be    = tb_owns ? tb_be : da_be;
  assign ma_wdata = tb_owns ? tb_wdata : da_wdata;
  assign mb_req   = tb_owns ? 1'b0 : db_req;
  assign mb_we    = db_we;
  assign mb_addr  = db_addr;
  assign mb_be    = db_be;
  assign mb_wdata = db_wdata;

  assign da_gnt    = ma_gnt && !tb_owns;
  assign da_rvalid = ma_rvalid && !tb_owns;
  assign da_rdata  = ma_rdata;
  assign db_gnt    = mb_gnt && !tb_owns;
  assign db_rvalid = mb_rvalid && !tb_owns;
  assign db_rdata  = mb_rdata;

  fdsp_cluster u_dut (
      .clk(clk),
      .rst_n(cluster_rst_n),
      .boot_addr(BOOT_ADDR),
      .pf_req_valid(pf_req_valid),
      .pf_req_ready(pf_req_ready),
      .pf_req_addr(pf_req_addr),
      .pf_rsp_valid(pf_rsp_valid),
      .pf_rsp_ready(pf_rsp_ready),
      .pf_rsp_data(pf_rsp_data),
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
      .irq(irq),
      .nmi(nmi)
  );

  fdsp_l1d u_l1d (
      .clk(clk),
      .rst_n(rst_n),
      .da_req(ma_req),
      .da_gnt(ma_gnt),
      .da_we(ma_we),
      .da_addr(ma_addr),
      .da_be(ma_be),
      .da_wdata(ma_wdata),
      .da_rvalid(ma_rvalid),
      .da_rdata(ma_rdata),
      .db_req(mb_req),
      .db_gnt(mb_gnt),
      .db_we(mb_we),
      .db_addr(mb_addr),
      .db_be(mb_be),
      .db_wdata(mb_wdata),
      .db_rvalid(mb_rvalid),
      .db_rdata(mb_rdata),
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

  fdsp_l1p_model u_l1p (
      .clk(clk),
      .rst_n(cluster_rst_n),
      .pf_req_valid(pf_req_valid),
      .pf_req_ready(pf_req_ready),
      .pf_req_addr(pf_req_addr),
      .pf_rsp_valid(pf_rsp_valid),
      .pf_rsp_ready(pf_rsp_ready),
      .pf_rsp_data(pf_rsp_data)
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

  fdsp_irq_source #(
      .NUM_IRQ(NUM_IRQ)
  ) u_irq (
      .clk  (clk),
      .rst_n(cluster_rst_n),
      .irq  (source_irq),
      .nmi  (nmi)
  );

  // Clock of 2.5 ns
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  fdsp_test test;
  fdsp_irq_test irq_test;
  string test_name;
  string place;
  int unsigned seed;
  int errors = 0;

  // Done, failure and mark stores seen at the cluster's ports
  bit done = 1'b0;
  bit fail = 1'b0;
  logic [31:0] done_data;
  logic [31:0] fail_data;
  int mark_count = 0;
  longint unsigned cluster_stores = 0;
  longint unsigned cluster_loads = 0;

  // Fault records of the directed fault test, put into the model's memory at the register
  // window as the faulting access is granted. A denied store leaves memory as it was.
  sys_fault_test fault_test;
  int faults_recorded = 0;

  function automatic void watch_faults(logic we, logic [31:3] addr, logic [7:0] be);
    if (fault_test == null || fdsp_check::model == null) return;
    if (fault_test.records.size() > 0 && {addr, 3'b0} == fault_test.records[0].trigger &&
        we == fault_test.records[0].store) begin
      fault_record_t record = fault_test.records.pop_front();
      if (record.store) fdsp_check::model.dmem.write64(record.trigger, test.data.read64(record.trigger));
      fdsp_check::model.dmem.write32(REG_BASE + REG_FAULT_ADDR, record.fault_addr);
      fdsp_check::model.dmem.write32(REG_BASE + REG_FAULT_INFO, record.fault_info);
      faults_recorded++;
    end
    if (we && {addr, 3'b0} == ((REG_BASE + REG_FAULT_CLEAR) & ~32'h7) && be[7:4] != 0)
      fdsp_check::model.dmem.write32(REG_BASE + REG_FAULT_INFO,
                                     fdsp_check::model.dmem.read32(REG_BASE + REG_FAULT_INFO) & ~32'h3);
  endfunction

  function automatic void watch_store(logic [31:3] addr, logic [63:0] wdata);
    if (addr == DONE_ADDR[31:3]) begin
      done = 1'b1;
      done_data = wdata[32*DONE_ADDR[2]+:32];
    end
    if (addr == FAIL_ADDR[31:3]) begin
      fail = 1'b1;
      fail_data = wdata[32*FAIL_ADDR[2]+:32];
    end
    if (addr == MARK_ADDR[31:3]) mark_count++;
  endfunction

  // Cycle counts since the cluster's last reset release
  longint unsigned cycle = 0;
  longint unsigned stall_cycles = 0;
  always @(posedge clk) begin
    if (!cluster_rst_n) begin
      cycle <= 0;
      stall_cycles <= 0;
    end else begin
      cycle <= cycle + 1;
      if (u_dut.issue.stall === 1'b1) stall_cycles <= stall_cycles + 1;
      if (!tb_owns) begin
        if (da_req && da_gnt) watch_faults(da_we, da_addr, da_be);
        if (db_req && db_gnt) watch_faults(db_we, db_addr, db_be);
        if (da_req && da_gnt) begin
          if (da_we) begin
            cluster_stores++;
            watch_store(da_addr, da_wdata);
          end else cluster_loads++;
        end
        if (db_req && db_gnt) begin
          if (db_we) begin
            cluster_stores++;
            watch_store(db_addr, db_wdata);
          end else cluster_loads++;
        end
      end
    end
  end

  // Stall cycles of the cluster by cause. A stall cycle counts once, under the first cause
  // that applies at the ports:
  //   miss, uncached, write or maintenance: l1d_stall is high, and the blocking operation's
  //     first shared-memory request was a read line, a read doubleword, or neither
  //   grant held: a request waits with its grant low, and the grants have not both been high
  //     since l1d_stall last fell
  //   bank conflict: any other cycle in which a request waits with its grant low
  //   load data: a granted load has not returned its data yet
  //   other: none of these, which leaves the fetch
  typedef enum int {
    CAUSE_MISS,
    CAUSE_UNCACHED,
    CAUSE_WRITE,
    CAUSE_HELD,
    CAUSE_CONFLICT,
    CAUSE_LOAD,
    CAUSE_OTHER,
    CAUSE_COUNT
  } stall_cause_e;
  localparam string CAUSE_NAMES[CAUSE_COUNT] = '{
      "miss",
      "uncached access",
      "write buffer or maintenance",
      "grant held",
      "bank conflict",
      "load data",
      "other"
  };
  longint unsigned cause_cycles[CAUSE_COUNT];
  longint unsigned episode_cycles = 0;
  stall_cause_e episode_cause;
  bit episode_known = 1'b0;
  bit in_tail = 1'b0;
  int loads_out_a = 0;
  int loads_out_b = 0;
  longint unsigned blocking_operations[CAUSE_COUNT];

  initial foreach (cause_cycles[index]) begin
    cause_cycles[index] = 0;
    blocking_operations[index] = 0;
  end

  function automatic void end_episode();
    if (episode_cycles == 0) return;
    if (!episode_known) episode_cause = CAUSE_WRITE;
    cause_cycles[episode_cause] += episode_cycles;
    blocking_operations[episode_cause]++;
    episode_cycles = 0;
    episode_known  = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!cluster_rst_n || tb_owns) begin
      end_episode();
      in_tail = 1'b0;
      loads_out_a = 0;
      loads_out_b = 0;
    end else begin
      if (l1d_stall) begin
        episode_cycles++;
        if (!episode_known && sm_req_valid && sm_req_ready &&
            (sm_req_kind == 2'd0 || sm_req_kind == 2'd1)) begin
          episode_cause = sm_req_kind == 2'd0 ? CAUSE_MISS : CAUSE_UNCACHED;
          episode_known = 1'b1;
        end
        in_tail = 1'b1;
      end else begin
        end_episode();
        if (ma_gnt && mb_gnt) in_tail = 1'b0;
        if (u_dut.issue.stall === 1'b1) begin
          if ((da_req && !da_gnt) || (db_req && !db_gnt))
            cause_cycles[in_tail ? CAUSE_HELD : CAUSE_CONFLICT]++;
          else if (loads_out_a > 0 || loads_out_b > 0) cause_cycles[CAUSE_LOAD]++;
          else cause_cycles[CAUSE_OTHER]++;
        end
      end
      loads_out_a += int'(da_req && da_gnt && !da_we) - int'(da_rvalid);
      loads_out_b += int'(db_req && db_gnt && !db_we) - int'(db_rvalid);
    end
  end

  // Edges at which two first claims meet on one bank, by the claim rule of the controller: a
  // load claims at the end of its grant cycle and a store one cycle later, in the SRAM part
  // bank offset[5:3] and at a cacheable external address banks k and k XOR 4. Claims of
  // accesses that wait are left out, so the count is a lower bound of the bank conflicts.
  longint unsigned claim_meetings = 0;
  bit [7:0] store_claims[2] = '{8'h0, 8'h0};

  function automatic bit [7:0] claims_of(logic [31:3] addr);
    bit [31:0] byte_addr = {addr, 3'b0};
    bit [2:0] bank = byte_addr[5:3];
    if (in_ram_window(byte_addr) && byte_addr - RAM_BASE < sram_limit()) return 8'(1) << bank;
    if (!in_ram_window(byte_addr) && !in_register_window(byte_addr) &&
        fdsp_sys_setup::cache_size != 0 && int'(byte_addr[31:24]) == fdsp_sys_setup::cached_region)
      return (8'(1) << bank) | (8'(1) << (bank ^ 3'd4));
    return 8'h0;
  endfunction

  always @(posedge clk) begin
    bit [7:0] claims_a, claims_b;
    if (!cluster_rst_n || tb_owns) store_claims = '{8'h0, 8'h0};
    else begin
      claims_a = store_claims[0];
      claims_b = store_claims[1];
      store_claims = '{8'h0, 8'h0};
      if (da_req && da_gnt) begin
        if (da_we) store_claims[0] = claims_of(da_addr);
        else claims_a |= claims_of(da_addr);
      end
      if (db_req && db_gnt) begin
        if (db_we) store_claims[1] = claims_of(db_addr);
        else claims_b |= claims_of(db_addr);
      end
      if ((claims_a & claims_b) != 0) claim_meetings++;
    end
  end

  // Stall counts at the marks a test stores
  longint unsigned mark_stalls[$];
  longint unsigned mark_cycles[$];
  longint unsigned mark_causes[$];
  longint unsigned mark_meetings[$];
  int last_mark = 0;
  always @(posedge clk) begin
    if (cluster_rst_n && mark_count != last_mark) begin
      mark_stalls.push_back(stall_cycles);
      mark_cycles.push_back(cycle);
      mark_meetings.push_back(claim_meetings);
      for (int cause = 0; cause < CAUSE_COUNT; cause++)
      mark_causes.push_back(cause_cycles[cause] +
                            ((episode_known ? episode_cause : CAUSE_WRITE) == cause ? episode_cycles : 0));
      last_mark = mark_count;
    end else if (!cluster_rst_n) last_mark = 0;
  end

  // Interrupt edges placed at packets, as in the cluster testbench
  task automatic irq_pulse(bit [12:0] lines, int delay, int hold);
    repeat (delay) @(negedge clk);
    for (int line = 0; line <= NUM_IRQ; line++) if (lines[line]) u_irq.set_line(line, 1'b1);
    repeat (hold) @(negedge clk);
    for (int line = 0; line <= NUM_IRQ; line++) if (lines[line]) u_irq.set_line(line, 1'b0);
  endtask

  always @(posedge clk) begin
    if (cluster_rst_n && irq_test != null && u_dut.issue.stall === 1'b0 &&
        u_dut.issue.e1_pkt.valid === 1'b1 && u_dut.issue.e1_kill === 1'b0) begin
      for (int index = irq_test.triggers.size() - 1; index >= 0; index--) begin
        if (irq_test.triggers[index].addr == u_dut.issue.e1_pkt.addr) begin
          automatic irq_trigger_t trigger = irq_test.triggers[index];
          fork
            irq_pulse(trigger.lines, trigger.delay, trigger.hold);
          join_none
          irq_test.triggers.delete(index);
        end
      end
    end
  end

  // Misses in flight: a read line accepted and its last response beat not yet. Responses come
  // back in request order, so a queue of request kinds names each one.
  int reads_in_flight = 0;
  logic [1:0] response_kinds[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_in_flight = 0;
      response_kinds.delete();
    end else begin
      if (sm_rsp_valid && sm_rsp_ready && sm_rsp_last && response_kinds.size() > 0) begin
        if (response_kinds[0] == 2'd0) reads_in_flight--;
        void'(response_kinds.pop_front());
      end
      if (sm_req_valid && sm_req_ready && (sm_req_kind != 2'd2 || sm_req_last)) begin
        response_kinds.push_back(sm_req_kind);
        if (sm_req_kind == 2'd0) reads_in_flight++;
      end
    end
  end

  // Run accesses on port A of the controller in order, and return the load data in order
  typedef struct {
    bit          we;
    bit [31:0]   addr;
    bit [7:0]    be;
    bit [63:0]   data;
  } access_t;

  task automatic run_accesses(input access_t accesses[$], output bit [63:0] loaded[$]);
    int issued = 0;
    int expected_loads = 0;
    int waited = 0;
    loaded.delete();
    foreach (accesses[index]) if (!accesses[index].we) expected_loads++;
    // Drive and sample at the falling edge, where the grant and the load data of the cycle are
    // stable, so that no sample races the controller's flops at the rising edge
    while (issued < accesses.size() || loaded.size() < expected_loads) begin
      @(negedge clk);
      if (ma_rvalid) loaded.push_back(ma_rdata);
      if (issued < accesses.size()) begin
        tb_req   = 1'b1;
        tb_we    = accesses[issued].we;
        tb_addr  = accesses[issued].addr[31:3];
        tb_be    = accesses[issued].be;
        tb_wdata = accesses[issued].data;
        if (ma_gnt) issued++;
      end else tb_req = 1'b0;
      waited++;
      if (waited > PORT_TIMEOUT + 4 * accesses.size()) begin
        $error("%s: testbench accesses did not finish, %0d of %0d granted, %0d of %0d loads back",
               test_name, issued, accesses.size(), loaded.size(), expected_loads);
        errors++;
        break;
      end
    end
    @(negedge clk);
    tb_req = 1'b0;
  endtask

  function automatic access_t store_access(bit [31:0] addr, bit [63:0] data, bit [7:0] be = 8'hFF);
    access_t access;
    access.we = 1'b1;
    access.addr = addr;
    access.be = be;
    access.data = data;
    return access;
  endfunction

  function automatic access_t load_access(bit [31:0] addr);
    access_t access;
    access.we = 1'b0;
    access.addr = addr;
    access.be = 8'hFF;
    access.data = 0;
    return access;
  endfunction

  function automatic access_t register_store(bit [31:0] offset, bit [31:0] value);
    return store_access(REG_BASE + offset, offset[2] ? {value, 32'h0} : {32'h0, value},
                        offset[2] ? 8'hF0 : 8'h0F);
  endfunction

  function automatic bit [31:0] sram_limit();
    return RAM_BYTES - fdsp_sys_setup::cache_bytes();
  endfunction

  // Rows that were cache at any size the program set are undefined as SRAM afterwards
  function automatic bit [31:0] compare_limit();
    int size = fdsp_sys_setup::largest_size > fdsp_sys_setup::cache_size ?
        fdsp_sys_setup::largest_size : fdsp_sys_setup::cache_size;
    return RAM_BYTES - fdsp_sys_setup::bytes_of(size);
  endfunction

  function automatic bit in_register_window(bit [31:0] addr);
    return addr >= REG_BASE && addr < REG_BASE + 32'h1000;
  endfunction

  function automatic bit in_ram_window(bit [31:0] addr);
    return addr >= RAM_BASE && addr < RAM_BASE + RAM_BYTES;
  endfunction

  // Fill the shared memory with the data image, and every 4 KB page that it or the test's
  // checks touch with zeros elsewhere, so that the flat memory of the reference model matches it
  function automatic void load_shared(fdsp_image image);
    bit pages[bit [19:0]];
    pages[DONE_ADDR[31:12]] = 1'b1;
    foreach (test.checks[index])
    if (!in_ram_window(test.checks[index].addr)) pages[test.checks[index].addr[31:12]] = 1'b1;
    foreach (image.words[index]) begin
      bit [31:0] addr = {index, 2'b00};
      if (!in_ram_window(addr) && !in_register_window(addr)) pages[addr[31:12]] = 1'b1;
    end
    foreach (pages[page])
    for (int dword = 0; dword < 512; dword++) begin
      bit [31:0] addr = {page, 12'h0} + 32'(8 * dword);
      u_shm.contents[addr[31:3]] = image.read64(addr);
    end
  endfunction

  // Write the whole SRAM part through port A from the image, zeros where it has no data
  task automatic load_sram(fdsp_image image);
    access_t accesses[$];
    bit [63:0] loaded[$];
    for (bit [31:0] offset = 0; offset < sram_limit(); offset += 8)
    accesses.push_back(store_access(RAM_BASE + offset, image.read64(RAM_BASE + offset)));
    run_accesses(accesses, loaded);
    $display("[%s] SRAM part written through port A, %0d doublewords", test_name, accesses.size());
  endtask

  // Set the cache size and the attribute bit from the testbench, before the program runs
  task automatic configure_by_testbench();
    access_t accesses[$];
    bit [63:0] loaded[$];
    if (fdsp_sys_setup::cache_size != 0)
      accesses.push_back(register_store(REG_SIZE, 32'(fdsp_sys_setup::cache_size)));
    if (fdsp_sys_setup::cached_region >= 0)
      accesses.push_back(register_store(REG_ATTR0 + 4 * (fdsp_sys_setup::cached_region / 32),
                                        32'(1) << (fdsp_sys_setup::cached_region % 32)));
    run_accesses(accesses, loaded);
  endtask

  // Load every doubleword of the image outside the windows, so that the program starts warm
  task automatic warm_up(fdsp_image image);
    access_t accesses[$];
    bit [63:0] loaded[$];
    bit lines[bit [25:0]];
    int mismatches = 0;
    foreach (image.words[index]) begin
      bit [31:0] addr = {index, 2'b00};
      if (!in_ram_window(addr) && !in_register_window(addr) && addr[31:24] ==
          8'(fdsp_sys_setup::cached_region))
        lines[addr[31:6]] = 1'b1;
    end
    foreach (test.checks[index])
    if (test.checks[index].addr[31:24] == 8'(fdsp_sys_setup::cached_region))
      lines[test.checks[index].addr[31:6]] = 1'b1;
    foreach (lines[line]) accesses.push_back(load_access({line, 6'h0}));
    run_accesses(accesses, loaded);
    foreach (loaded[index]) begin
      bit [63:0] expected = image.read64(accesses[index].addr);
      if (loaded[index] !== expected) begin
        mismatches++;
        if (mismatches <= 10)
          $error("%s: warm-up load of %h returned %h, expected %h", test_name,
                 accesses[index].addr, loaded[index], expected);
      end
    end
    errors += mismatches;
    $display("[%s] warm-up pass: %0d lines loaded through port A", test_name, lines.size());
  endtask

  // Read the SRAM part back, write the cache back and compare both with the model's memory
  task automatic compare_final(fdsp_image final_data);
    access_t accesses[$];
    bit [63:0] loaded[$];
    int compared = 0;
    int mismatches = 0;
    int skipped = 0;
    int kept_old = 0;
    bit [31:0] limit = compare_limit();

    for (bit [31:0] offset = 0; offset < limit; offset += 8)
    accesses.push_back(load_access(RAM_BASE + offset));
    run_accesses(accesses, loaded);
    foreach (loaded[index]) begin
      bit [31:0] addr = accesses[index].addr;
      bit [63:0] expected = fdsp_check::model.dmem.read64(addr);
      bit allowed = 1'b1;
      compared++;

      // Accept bytes that a reset left free to hold their value from before the store
      if (loaded[index] !== expected) begin
        for (int b = 0; b < 8; b++)
        if (!fdsp_check::model.may_hold(addr + 32'(b), loaded[index][8*b+:8])) allowed = 1'b0;
        if (allowed) kept_old++;
      end
      if (loaded[index] !== expected && !allowed) begin
        mismatches++;
        if (mismatches <= 20)
          $error("%s: SRAM part at %h holds %h, model %h", test_name, addr, loaded[index], expected);
      end
      final_data.write64(addr, loaded[index]);
    end

    if (fdsp_sys_setup::cache_size != 0) begin
      accesses.delete();
      accesses.push_back(register_store(REG_MAINT_CMD, 32'h1));
      run_accesses(accesses, loaded);
      repeat (4) @(negedge clk);
      while (l1d_stall) @(negedge clk);
      $display("[%s] global writeback done", test_name);
    end

    foreach (fdsp_check::model.dmem.words[index]) begin
      bit [31:0] addr = {index, 2'b00};
      bit [63:0] held;
      bit [31:0] seen, expected;
      if (in_ram_window(addr) || in_register_window(addr)) continue;
      if (!u_shm.contents.exists(addr[31:3])) begin
        skipped++;
        continue;
      end
      held = u_shm.contents[addr[31:3]];
      seen = held[32*addr[2]+:32];
      expected = fdsp_check::model.dmem.words[index];
      compared++;
      if (seen !== expected) begin
        mismatches++;
        if (mismatches <= 20)
          $error("%s: shared memory at %h holds %h, model %h", test_name, addr, seen, expected);
      end
      final_data.write32(addr, seen);
    end
    $display("[%s] final memory: %0d doublewords and words compared with the model, %0d differ, %0d words outside the loaded pages not compared",
             test_name, compared, mismatches, skipped);
    $display("[%s] final memory: %0d doublewords of the SRAM part keep bytes from before a store that a reset left free",
             test_name, kept_old);
    if (skipped != 0) begin
      $error("%s: %0d words of the model lie outside the pages the shared memory was loaded with",
             test_name, skipped);
      errors++;
    end
    errors += mismatches;
  endtask

  // Compare the test's own expectations with the final memory
  function automatic int check_memory(fdsp_image final_data);
    int failures = 0;
    bit [63:0] seen;
    foreach (test.checks[index]) begin
      seen = final_data.read64(test.checks[index].addr);
      if ((seen & test.checks[index].mask) != (test.checks[index].data & test.checks[index].mask)) begin
        failures++;
        if (failures <= 20)
          $error("%s: %s at %h expected %h, seen %h (mask %h)", test_name, test.checks[index].what,
                 test.checks[index].addr, test.checks[index].data & test.checks[index].mask,
                 seen & test.checks[index].mask, test.checks[index].mask);
      end
    end
    $display("[%s] %0d memory checks, %0d failed", test_name, test.checks.size(), failures);
    return failures + test.check(final_data);
  endfunction

  function automatic void report_causes(string what, longint unsigned causes[CAUSE_COUNT]);
    string text = "";
    for (int cause = 0; cause < CAUSE_COUNT; cause++)
    text = {text, $sformatf("%s%s %0d", cause == 0 ? "" : ", ", CAUSE_NAMES[cause], causes[cause])};
    $display("[%s] KERNEL %s stall cycles by cause: %s", test_name, what, text);
  endfunction

  function automatic void report_marks();
    for (int index = 1; index < mark_stalls.size() && index < test.mark_names.size(); index++) begin
      longint unsigned causes[CAUSE_COUNT];
      $display("[%s] from %s to %s: %0d cycles, %0d stall cycles", test_name,
               test.mark_names[index-1], test.mark_names[index],
               mark_cycles[index] - mark_cycles[index-1], mark_stalls[index] - mark_stalls[index-1]);
      for (int cause = 0; cause < CAUSE_COUNT; cause++)
      causes[cause] = mark_causes[CAUSE_COUNT*index+cause] - mark_causes[CAUSE_COUNT*(index-1)+cause];
      report_causes($sformatf("%s to %s,", test.mark_names[index-1], test.mark_names[index]), causes);
      $display("[%s] KERNEL %s to %s, edges with first claims of both ports on one bank: %0d",
               test_name, test.mark_names[index-1], test.mark_names[index],
               mark_meetings[index] - mark_meetings[index-1]);
    end
  endfunction

  // Stores granted before a reset that may not have taken effect in the controller. A store
  // granted in cycle g writes at the end of its M1 (g+1) unless it is held, and its port's grant
  // is low in every cycle that begins with it held. So it has taken effect before the reset edge
  // when its port's grant is high in cycle g+2, or in a later cycle whose closing edge still has
  // rst_n high. The grant may rise while a held store runs its M1 again, which is why a grant
  // seen only in the cycle the reset edge closes proves nothing. Bytes of the SRAM part left
  // open at the first edge with rst_n low may hold either value afterwards. Posted stores need
  // no such rule, because the shared memory takes the model's memory at every reset.
  typedef struct {
    bit port;
    int age;
    store_xfer_t xfer;
  } open_store_t;
  open_store_t open_stores[$];
  store_xfer_t granting[2];
  bit granting_valid[2] = '{1'b0, 1'b0};
  bit port_gnt[2] = '{1'b0, 1'b0};
  bit in_reset_edge = 1'b1;
  int stores_left_free = 0;
  int stores_freed_total = 0;

  // Sample the grants of the cycle and the transfers they take from the model's queues
  always @(negedge clk) begin
    granting_valid = '{1'b0, 1'b0};
    port_gnt = '{da_gnt === 1'b1, db_gnt === 1'b1};
    if (!tb_owns && cluster_rst_n && fdsp_check::model != null) begin
      if (da_req && da_gnt && da_we && fdsp_check::model.stores[0].size() > 0) begin
        granting[0] = fdsp_check::model.stores[0][0];
        granting_valid[0] = 1'b1;
      end
      if (db_req && db_gnt && db_we && fdsp_check::model.stores[1].size() > 0) begin
        granting[1] = fdsp_check::model.stores[1][0];
        granting_valid[1] = 1'b1;
      end
    end
  end

  function automatic void leave_open_stores_free();
    stores_left_free = 0;
    foreach (open_stores[index]) begin
      open_store_t store = open_stores[index];
      bit [31:0] addr = {store.xfer.addr, 3'b0};
      if (store.age + 1 == 2 && port_gnt[store.port]) continue;
      if (!in_ram_window(addr)) continue;
      fdsp_check::model.leave_free(store.xfer);
      stores_left_free++;
      $display("[%s] reset: store of port %s to %h (be %h) granted %0d cycles before the reset edge may be lost",
               test_name, store.port ? "B" : "A", addr, store.xfer.be, store.age + 1);
    end
    stores_freed_total += stores_left_free;
    open_stores.delete();
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!in_reset_edge && fdsp_check::model != null) leave_open_stores_free();
      open_stores.delete();
      in_reset_edge = 1'b1;
    end else begin
      in_reset_edge = 1'b0;
      if (cluster_rst_n && !tb_owns) begin
        for (int index = open_stores.size() - 1; index >= 0; index--) begin
          open_stores[index].age++;
          if (open_stores[index].age >= 2 && port_gnt[open_stores[index].port]) open_stores.delete(index);
        end
        for (int port = 0; port < 2; port++) begin
          if (granting_valid[port]) begin
            open_store_t store;
            store.port = port[0];
            store.age = 0;
            store.xfer = granting[port];
            open_stores.push_back(store);
          end
        end
      end else open_stores.delete();
    end
  end

  // Resets in mid-miss: after the given cycles, the next cycle with a read line in flight and
  // l1d_stall high, or with +RESET_IN_STALL any cycle with l1d_stall high. The shared memory
  // then takes the model's memory, because the controller may lose posted stores and dirty
  // lines at a reset.
  int reset_in_miss = 0;
  bit reset_in_any_stall = 1'b0;
  int reset_after = 300;
  int reset_at;
  fdsp_rng reset_rng;
  int resets_done = 0;

  task automatic reset_both(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    load_shared(fdsp_check::model.dmem);
    rst_n = 1'b1;
  endtask

  initial begin
    fdsp_image final_data;
    rst_n = 1'b0;
    cluster_hold = 1'b1;
    tb_owns = 1'b1;
    tb_req = 1'b0;
    tb_we = 1'b0;
    tb_addr = '0;
    tb_be = '0;
    tb_wdata = '0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sys_random";
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("PLACE=%s", place)) place = "sram";
    void'($value$plusargs("RESET_IN_MISS=%d", reset_in_miss));
    void'($value$plusargs("RESET_AFTER=%d", reset_after));
    reset_in_any_stall = $test$plusargs("RESET_IN_STALL");

    // Place the data and choose the controller's setup
    case (place)
      "sram": begin
        fdsp_sys_setup::base = RAM_BASE;
        fdsp_sys_setup::cache_size = 0;
      end
      "cached": begin
        fdsp_sys_setup::base = CACHED_BASE;
        fdsp_sys_setup::cache_size = 4;
        fdsp_sys_setup::cached_region = int'(CACHED_BASE[31:24]);
      end
      "uncached": begin
        fdsp_sys_setup::base = UNCACHED_BASE;
        fdsp_sys_setup::cache_size = 0;
      end
      default: $fatal(1, "no data placement named %s", place);
    endcase
    void'($value$plusargs("SIZE=%d", fdsp_sys_setup::cache_size));
    fdsp_rand_gen::window = fdsp_sys_setup::base + WINDOW_OFFSET;
    fdsp_kernel_test::data_base = fdsp_sys_setup::base;
    for (int index = 0; index < 3; index++)
    void'($value$plusargs($sformatf("ARRAY_OFFSET%0d=%%h", index), fdsp_kernel_test::array_offset[index]));

    test = create_sys_test(test_name, seed);
    if (test == null) $fatal(1, "no test named %s", test_name);
    void'($cast(irq_test, test));
    void'($cast(fault_test, test));
    if ($test$plusargs("DATA_WAIT")) $display("[%s] +DATA_WAIT is ignored, the controller sets the data timing", test_name);
    test.data_profile = WAIT_RANDOM;
    if ($test$plusargs("FETCH_WAIT")) begin
      string wait_option;
      void'($value$plusargs("FETCH_WAIT=%s", wait_option));
      test.fetch_profile = wait_option == "zero" ? WAIT_ZERO : WAIT_RANDOM;
    end
    void'($value$plusargs("MAX_CYCLES=%d", test.max_cycles));

    $display("[%s] building the program, seed %0d, data at %h (%s), cache size code %0d, set up by the %s",
             test_name, seed, fdsp_sys_setup::base, place, fdsp_sys_setup::cache_size,
             fdsp_sys_setup::program_configures ? "program" : "testbench");
    test.build();
    $display("[%s] fetch %s, %0d program words, %0d data words", test_name,
             test.fetch_profile == WAIT_ZERO ? "zero-wait" : "random", test.prog.img.words.size(),
             test.data.words.size());
    u_l1p.configure(seed, test.fetch_profile);
    u_shm.configure(seed);
    u_l1p.clear_image();
    foreach (test.prog.img.words[index]) u_l1p.write_word({index, 2'b00}, test.prog.img.words[index]);
    load_shared(test.data);
    fdsp_check::program_image = test.prog.img;
    fdsp_check::data_image = test.data;

    // Controller out of reset first, written and set up through port A
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    load_sram(test.data);
    if (!fdsp_sys_setup::program_configures) begin
      configure_by_testbench();
      if (fdsp_sys_setup::cached_region >= 0 && fdsp_sys_setup::cache_size != 0) warm_up(test.data);
    end

    // Cluster out of reset, with the ports handed over
    if (irq_test != null) begin
      for (int line = 0; line <= NUM_IRQ; line++) u_irq.set_line(line, irq_test.reset_levels[line]);
    end
    @(negedge clk);
    tb_owns = 1'b0;
    cluster_hold = 1'b0;
    if (irq_test != null) begin
      for (int line = 0; line <= NUM_IRQ; line++)
      u_irq.set_line(line, irq_test.release_levels[line]);
      u_irq.configure(seed, irq_test.random_edges, irq_test.edge_percent, irq_test.random_nmi);
    end
    $display("[%s] cluster reset released", test_name);

    // Resets of both blocks at cycles the test chose
    foreach (test.reset_cycles[index]) begin
      repeat (test.reset_cycles[index]) begin
        @(negedge clk);
        if (done) break;
      end
      if (done) begin
        $error("%s: program finished before reset %0d", test_name, index);
        errors++;
        break;
      end
      $display("[%s] reset of both blocks at cycle %0d, l1d_stall %b", test_name, cycle, l1d_stall);
      reset_both(1 + index);
      resets_done++;
    end

    // Resets of both blocks in mid-miss, each after a number of cycles drawn from the seed
    reset_rng = new(seed ^ 32'h5E5E_0001);
    reset_at = reset_after + reset_rng.range(0, 400);
    while (resets_done < reset_in_miss && !done && !fail && cycle < test.max_cycles) begin
      @(negedge clk);
      if (cycle >= reset_at && (reads_in_flight > 0 || reset_in_any_stall) && l1d_stall) begin
        $display("[%s] reset of both blocks at cycle %0d with %0d read lines and %0d requests in all outstanding",
                 test_name, cycle, reads_in_flight, response_kinds.size());
        reset_both(2);
        resets_done++;
        reset_at = reset_after + reset_rng.range(0, 400);
      end
    end
    if (resets_done < reset_in_miss) begin
      $error("%s: %0d of %0d resets in mid-miss happened", test_name, resets_done, reset_in_miss);
      errors++;
    end

    // Wait for the done store or the watchdog
    while (!done && !fail && cycle < test.max_cycles) begin
      @(negedge clk);
      if (cycle % 20000 == 0 && cycle != 0)
        $display("[%s] cycle %0d, %0d packets checked", test_name, cycle, fdsp_check::packets_checked);
    end
    if (fail) begin
      $error("%s: unexpected exception, EFR %h, at cycle %0d", test_name, fail_data, cycle);
      errors++;
    end else if (!done) begin
      $error("%s: watchdog, no done store within %0d cycles", test_name, test.max_cycles);
      errors++;
    end else begin
      $display("[%s] done store at cycle %0d (code %h)", test_name, cycle, done_data);
      if (done_data != DONE_CODE) begin
        $error("%s: done code %h, expected %h", test_name, done_data, DONE_CODE);
        errors++;
      end
    end
    if (irq_test != null) u_irq.random_enable = 1'b0;
    repeat (DRAIN_CYCLES) @(negedge clk);
    end_episode();

    $display("[%s] %0d cycles, %0d stall cycles, %0d fetch requests, %0d loads, %0d stores, %0d shared-memory requests (%0d failed)",
             test_name, cycle, stall_cycles, u_l1p.request_count, cluster_loads, cluster_stores,
             u_shm.requests, u_shm.failed);
    report_causes("whole run,", cause_cycles);
    $display("[%s] KERNEL whole run, edges with first claims of both ports on one bank: %0d",
             test_name, claim_meetings);
    $display("[%s] blocking operations: %0d misses, %0d uncached loads, %0d write buffer or maintenance",
             test_name, blocking_operations[CAUSE_MISS], blocking_operations[CAUSE_UNCACHED],
             blocking_operations[CAUSE_WRITE]);
    report_marks();
    errors += test.measure(mark_cycles, mark_stalls);
    if (fault_test != null) begin
      $display("[%s] %0d fault records put into the model, %0d left", test_name, faults_recorded,
               fault_test.records.size());
      if (fault_test.records.size() != 0) begin
        $error("%s: %0d faulting accesses never reached the ports", test_name,
               fault_test.records.size());
        errors++;
      end
    end
    errors += u_l1p.errors + u_shm.errors;
    if (fdsp_check::model != null)
      $display("[%s] %0d stores left free by resets (%0d bytes), %0d loads of their bytes checked, %0d returned the old bytes",
               test_name, stores_freed_total, fdsp_check::model.reset_bytes_freed,
               fdsp_check::model.reset_loads_checked, fdsp_check::model.reset_loads_old);

    // Ports back to the testbench once the cluster has gone quiet
    final_data = new();
    if (done && fdsp_check::model != null) begin
      if (da_req || db_req) begin
        $error("%s: the cluster still requests data after the done store", test_name);
        errors++;
      end
      tb_owns = 1'b1;
      compare_final(final_data);
      errors += check_memory(final_data);
    end
    errors += fdsp_check::report();
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

  // The cluster must not request while the testbench owns the ports
  always @(posedge clk) begin
    if (cluster_rst_n && tb_owns && (da_req === 1'b1 || db_req === 1'b1)) begin
      $error("%s: cluster data request while the testbench owns the ports", test_name);
      errors++;
    end
  end

endmodule
