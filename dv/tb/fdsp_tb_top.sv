// Cluster testbench top

module fdsp_tb_top;
  import fdsp_asm_pkg::*;
  import fdsp_tb_pkg::*;
  import fdsp_ref_pkg::*;
  import fdsp_tests_pkg::*;

  localparam int NUM_IRQ = 12;
  localparam logic [31:9] BOOT_ADDR = 23'h0;
  localparam int RESET_CYCLES = 5;
  localparam int DRAIN_CYCLES = 40;

  logic               clk;
  logic               rst_n;

  logic               pf_req_valid;
  logic               pf_req_ready;
  logic [       31:5] pf_req_addr;
  logic               pf_rsp_valid;
  logic               pf_rsp_ready;
  logic [      255:0] pf_rsp_data;

  logic               da_req;
  logic               da_gnt;
  logic               da_we;
  logic [       31:3] da_addr;
  logic [        7:0] da_be;
  logic [       63:0] da_wdata;
  logic               da_rvalid;
  logic [       63:0] da_rdata;
  logic               db_req;
  logic               db_gnt;
  logic               db_we;
  logic [       31:3] db_addr;
  logic [        7:0] db_be;
  logic [       63:0] db_wdata;
  logic               db_rvalid;
  logic [       63:0] db_rdata;
  logic               l1d_stall;

  logic [NUM_IRQ-1:0] irq;
  logic               nmi;

  logic               done;
  logic [       31:0] done_data;
  logic               fail;
  logic [       31:0] fail_data;
  int                 mark_count;

  fdsp_cluster u_dut (
      .clk(clk),
      .rst_n(rst_n),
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

  fdsp_l1p_model u_l1p (
      .clk(clk),
      .rst_n(rst_n),
      .pf_req_valid(pf_req_valid),
      .pf_req_ready(pf_req_ready),
      .pf_req_addr(pf_req_addr),
      .pf_rsp_valid(pf_rsp_valid),
      .pf_rsp_ready(pf_rsp_ready),
      .pf_rsp_data(pf_rsp_data)
  );

  fdsp_l1d_model u_l1d (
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
      .done(done),
      .done_data(done_data),
      .fail(fail),
      .fail_data(fail_data),
      .mark_count(mark_count)
  );

  fdsp_irq_source #(
      .NUM_IRQ(NUM_IRQ)
  ) u_irq (
      .clk  (clk),
      .rst_n(rst_n),
      .irq  (irq),
      .nmi  (nmi)
  );

  // Clock of 2.5 ns
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // Cycle and stall counts since the last reset
  longint unsigned cycle;
  longint unsigned total_cycles;
  longint unsigned stall_cycles;
  always @(posedge clk) begin
    total_cycles++;
    if (!rst_n) begin
      cycle <= 0;
      stall_cycles <= 0;
    end else begin
      cycle <= cycle + 1;
`ifndef FDSP_NETLIST
      if (u_dut.issue.stall === 1'b1) stall_cycles <= stall_cycles + 1;
`endif
    end
  end

  // Stall counts between the marks a test stores
  longint unsigned mark_stalls[$];
  longint unsigned mark_cycles[$];
  int last_mark = 0;
  always @(posedge clk) begin
    if (rst_n && mark_count != last_mark) begin
      mark_stalls.push_back(stall_cycles);
      mark_cycles.push_back(cycle);
      last_mark = mark_count;
    end else if (!rst_n) last_mark = 0;
  end

  // Edges placed by interrupt tests, and the cycles from each edge to its vector
  fdsp_irq_test irq_test;
  longint unsigned irq_clock = 0;
  longint unsigned irq_edge_clock[13];
  bit irq_measure[13];

  task automatic irq_pulse(bit [12:0] lines, int delay, int hold);
    repeat (delay) @(negedge clk);
    for (int line = 0; line <= NUM_IRQ; line++) begin
      if (lines[line]) begin
        u_irq.set_line(line, 1'b1);
        irq_edge_clock[line] = irq_clock + 1;
        irq_measure[line] = 1'b1;
      end
    end
    repeat (hold) @(negedge clk);
    for (int line = 0; line <= NUM_IRQ; line++) if (lines[line]) u_irq.set_line(line, 1'b0);
  endtask

  task automatic irq_fire(irq_trigger_t trigger);
    fork
      irq_pulse(trigger.lines, trigger.delay, trigger.hold);
    join_none
  endtask

`ifndef FDSP_NETLIST
  always @(posedge clk) begin
    irq_clock++;
    if (rst_n && irq_test != null && u_dut.issue.stall === 1'b0 &&
        u_dut.issue.e1_pkt.valid === 1'b1 && u_dut.issue.e1_kill === 1'b0) begin
      // Fire the edges placed at this packet, once each
      for (int index = irq_test.triggers.size() - 1; index >= 0; index--) begin
        if (irq_test.triggers[index].addr == u_dut.issue.e1_pkt.addr) begin
          irq_fire(irq_test.triggers[index]);
          irq_test.triggers.delete(index);
        end
      end

      // A packet at a vector ends the measurement of its line
      for (int line = 0; line <= NUM_IRQ; line++) begin
        if (irq_measure[line] && u_dut.issue.e1_pkt.addr ==
            {BOOT_ADDR, 9'd0} + 32 * (line == NUM_IRQ ? 1 : line + 4)) begin
          irq_test.latencies.push_back(int'(irq_clock - irq_edge_clock[line]));
          irq_test.latency_lines.push_back(line);
          irq_measure[line] = 1'b0;
        end
      end
    end
  end
`endif

  fdsp_test test;
  string test_name;
  int unsigned seed;
  int errors;

  // Hand every issued packet to the test
`ifndef FDSP_NETLIST
  always @(posedge clk) begin
    if (rst_n && test != null && u_dut.issue.stall === 1'b0 && u_dut.issue.e1_pkt.valid === 1'b1 &&
        u_dut.issue.e1_kill === 1'b0)
      test.issued(u_dut.issue.e1_pkt.addr, cycle);
  end
`endif

  // Resets placed at packets; the first trigger left arms when its packet issues
  bit reset_armed = 1'b0;
  int reset_delay;
`ifndef FDSP_NETLIST
  always @(posedge clk) begin
    if (rst_n && !reset_armed && test != null && test.reset_triggers.size() > 0 &&
        u_dut.issue.stall === 1'b0 && u_dut.issue.e1_pkt.valid === 1'b1 &&
        u_dut.issue.e1_kill === 1'b0 && u_dut.issue.e1_pkt.addr == test.reset_triggers[0].addr) begin
      reset_delay = test.reset_triggers[0].delay;
      reset_armed = 1'b1;
    end
  end
`endif

`ifdef FDSP_NETLIST
  // Check that control outputs are known once reset has been released
  // A netlist has no internal names to watch, so the monitor is not bound and the stall count stays 0.
  // The write enable, address and byte enables of a port are checked only while its request is high,
  // because they come from registers without reset and the interface reads them only with a request.
  bit released = 1'b0;
  int unknown_outputs = 0;
  always @(posedge clk) begin
    if (rst_n === 1'b1) released = 1'b1;
    if (released && rst_n === 1'b1) begin
      if ($isunknown({pf_req_valid, pf_rsp_ready, da_req, db_req}) ||
          (pf_req_valid === 1'b1 && $isunknown(pf_req_addr)) ||
          (da_req === 1'b1 && $isunknown({da_we, da_addr, da_be})) ||
          (db_req === 1'b1 && $isunknown({db_we, db_addr, db_be}))) begin
        unknown_outputs++;
        if (unknown_outputs <= 10)
          $error("%s: unknown control output at cycle %0d: pf_req_valid %b pf_rsp_ready %b da_req %b da_we %b db_req %b db_we %b",
                 test_name, cycle, pf_req_valid, pf_rsp_ready, da_req, da_we, db_req, db_we);
      end
    end
  end
`endif

  // Hold reset for some cycles
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Copy the images into the memories and hand them to the monitor
  task automatic load_memories();
    fdsp_image image;
    image = test.prog.img;
    u_l1p.clear_image();
    foreach (image.words[index]) u_l1p.write_word({index, 2'b00}, image.words[index]);
    u_l1d.clear_contents();
    foreach (test.data.words[index]) u_l1d.write_word({index, 2'b00}, test.data.words[index]);
    fdsp_check::program_image = image;
    fdsp_check::data_image = test.data;
  endtask

  // Compare the final data memory with the test's expectations
  function automatic int check_memory();
    fdsp_image final_data;
    int failures = 0;
    bit [63:0] seen;
    final_data = new();
    foreach (u_l1d.contents[index]) final_data.write64({index, 3'b000}, u_l1d.contents[index]);
    foreach (test.checks[index]) begin
      seen = final_data.read64(test.checks[index].addr);
      if ((seen & test.checks[index].mask) != (test.checks[index].data & test.checks[index].mask)) begin
        failures++;
        if (failures <= 20)
          $error(
              "%s: %s at %h expected %h, seen %h (mask %h)",
              test_name,
              test.checks[index].what,
              test.checks[index].addr,
              test.checks[index].data & test.checks[index].mask,
              seen & test.checks[index].mask,
              test.checks[index].mask
          );
      end
    end
    $display("[%s] %0d memory checks, %0d failed", test_name, test.checks.size(), failures);
    return failures + test.check(final_data);
  endfunction

  // Report the stall counts between marks
  function automatic void report_marks();
    for (int index = 1; index < mark_stalls.size() && index < test.mark_names.size(); index++) begin
      $display("[%s] from %s to %s: %0d cycles, %0d stall cycles", test_name,
               test.mark_names[index-1], test.mark_names[index],
               mark_cycles[index] - mark_cycles[index-1],
               mark_stalls[index] - mark_stalls[index-1]);
    end
  endfunction

  function automatic string profile_name(wait_profile_e profile);
    return profile == WAIT_ZERO ? "zero-wait" : "random";
  endfunction

  initial begin
    string wait_option;
    rst_n  = 1'b0;
    errors = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "loop_kernel";
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    test = create_test(test_name, seed);
    if (test == null) $fatal(1, "no test named %s", test_name);

    // Plusargs override the test's wait profiles
    if ($value$plusargs("FETCH_WAIT=%s", wait_option))
      test.fetch_profile = wait_option == "zero" ? WAIT_ZERO : WAIT_RANDOM;
    if ($value$plusargs("DATA_WAIT=%s", wait_option))
      test.data_profile = wait_option == "zero" ? WAIT_ZERO : WAIT_RANDOM;
    void'($value$plusargs("MAX_CYCLES=%d", test.max_cycles));

    $display("[%s] building the program, seed %0d", test_name, seed);
    test.build();
    $display("[%s] fetch %s, data %s, %0d program words, %0d data words", test_name, profile_name(
             test.fetch_profile), profile_name(test.data_profile), test.prog.img.words.size(),
             test.data.words.size());
    if ($test$plusargs("DUMP_PROGRAM"))
      foreach (test.prog.img.words[index]) $display("program %h: %h", {index, 2'b00}, test.prog.img.words[index]);
    u_l1p.configure(seed, test.fetch_profile);
    u_l1d.configure(seed, test.data_profile);
    load_memories();

    // Interrupt lines through reset and in the first cycle after it
    if ($cast(irq_test, test)) begin
      @(negedge clk);
      for (int line = 0; line <= NUM_IRQ; line++) u_irq.set_line(line, irq_test.reset_levels[line]);
    end
    apply_reset(RESET_CYCLES);
    if (irq_test != null) begin
      for (int line = 0; line <= NUM_IRQ; line++)
      u_irq.set_line(line, irq_test.release_levels[line]);
      u_irq.configure(seed, irq_test.random_edges, irq_test.edge_percent, irq_test.random_nmi);
    end
    $display("[%s] reset released", test_name);

    // Resets in mid-traffic, counted from the previous release
    foreach (test.reset_cycles[index]) begin
      repeat (test.reset_cycles[index]) begin
        @(negedge clk);
        if (done) break;
      end
      if (done) begin
        $error("%s: program finished before reset %0d at cycle %0d", test_name, index,
               test.reset_cycles[index]);
        errors++;
        break;
      end
      $display("[%s] reset in traffic at cycle %0d (fetch requests %0d, data stores %0d)",
               test_name, cycle, u_l1p.request_count, u_l1d.store_count);
      apply_reset(1 + index);
      $display("[%s] reset released", test_name);
    end

    // Resets at packets, counted in clocks from the packet's issue
    while (test.reset_triggers.size() > 0 && !done && !fail && cycle < test.max_cycles) begin
      @(negedge clk);
      if (reset_armed) begin
        repeat (reset_delay) @(negedge clk);
        $display("[%s] reset %0d clocks after the packet at %h issued, at cycle %0d", test_name,
                 reset_delay, test.reset_triggers[0].addr, cycle);
        if (irq_test != null) begin
          fork
            begin
              @(negedge clk);
              for (int line = 0; line <= NUM_IRQ; line++)
              u_irq.set_line(line, irq_test.reset_levels[line]);
            end
          join_none
        end
        apply_reset(1);

        // Drive the release levels in the first cycle after reset, as at the first reset
        if (irq_test != null)
          for (int line = 0; line <= NUM_IRQ; line++)
          u_irq.set_line(line, irq_test.release_levels[line]);
        void'(test.reset_triggers.pop_front());
        reset_armed = 1'b0;
        $display("[%s] reset released", test_name);
      end
    end
    if (test.reset_triggers.size() > 0) begin
      $error("%s: %0d placed resets did not happen, the next at %h", test_name,
             test.reset_triggers.size(), test.reset_triggers[0].addr);
      errors++;
    end

    // Wait for the done store or the watchdog
    while (!done && !fail && cycle < test.max_cycles) begin
      @(negedge clk);
      if (cycle % 20000 == 0 && cycle != 0)
        $display(
            "[%s] cycle %0d, %0d packets checked", test_name, cycle, fdsp_check::packets_checked
        );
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

    // Final checks
    $display(
        "[%s] %0d cycles, %0d stall cycles, %0d fetch requests, %0d loads, %0d stores, %0d data stall cycles",
        test_name, cycle, stall_cycles, u_l1p.request_count, u_l1d.load_count, u_l1d.store_count,
        u_l1d.stall_cycles);
    report_marks();
    errors += test.measure(mark_cycles, mark_stalls);
    errors += u_l1p.errors + u_l1d.errors;
    if (done) errors += check_memory();
`ifdef FDSP_NETLIST
    $display("[%s] netlist run: %0d cycles with an unknown control output", test_name, unknown_outputs);
    if (!released) begin
      $error("%s: reset was never released", test_name);
      errors++;
    end
    errors += unknown_outputs;
`else
    errors += fdsp_check::report();
`endif
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
