// Top-level test on the reference model alone

module fdsp_model_alone;
  import fdsp_asm_pkg::*;
  import fdsp_tb_pkg::*;
  import fdsp_ref_pkg::*;
  import fdsp_tests_pkg::*;

  fdsp_test test;
  fdsp_ref_model model;
  string test_name;
  int unsigned seed;
  longint unsigned mark_cycles[$];
  longint unsigned mark_stalls[$];
  int errors;

  // Compare the model's data memory with the test's expectations
  function automatic int check_memory();
    int failures = 0;
    bit [63:0] seen;
    foreach (test.checks[index]) begin
      seen = model.dmem.read64(test.checks[index].addr);
      if ((seen & test.checks[index].mask) != (test.checks[index].data & test.checks[index].mask)) begin
        failures++;
        if (failures <= 20)
          $error(
              "%s: %s at %h expected %h, model %h",
              test_name,
              test.checks[index].what,
              test.checks[index].addr,
              test.checks[index].data & test.checks[index].mask,
              seen & test.checks[index].mask
          );
      end
    end
    $display("[%s] %0d memory checks, %0d failed", test_name, test.checks.size(), failures);
    return failures + test.check(model.dmem);
  endfunction

  initial begin
    bit done, failed;
    store_xfer_t transfer;
    int packets;
    errors = 0;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test = create_test(test_name, seed);
    if (test == null) $fatal(1, "no test named %s", test_name);
    $display("[%s] building the program, seed %0d", test_name, seed);
    test.build();
    model  = new(test.prog.img, test.data.clone(), 23'h0);

    // Step until the done or failure store; marks are stores to MARK_ADDR
    done   = 0;
    failed = 0;
    while (!done && !failed && longint'(model.cycle) < test.max_cycles) begin
      packets = model.packets;
      model.step();
      if (model.packets != packets) test.issued(model.expected_addr, longint'(model.cycle) - 1);
      for (int side = 0; side < 2; side++) begin
        while (model.stores[side].size() > 0) begin
          transfer = model.stores[side].pop_front();
          if ({transfer.addr, 3'b0} == {MARK_ADDR[31:3], 3'b0}) begin
            mark_cycles.push_back(longint'(model.cycle));
            mark_stalls.push_back(0);
          end
          if ({transfer.addr, 3'b0} == {DONE_ADDR[31:3], 3'b0}) done = 1;
          if ({transfer.addr, 3'b0} == {FAIL_ADDR[31:3], 3'b0}) failed = 1;
        end
      end
    end
    $display("[%s] model stopped at issue cycle %0d after %0d packets, %0d exceptions", test_name,
             model.cycle, model.packets, model.exceptions);
    if (failed) begin
      $error("%s: exception in the model, EFR %h at packet %h (word %h)", test_name, model.efr,
             model.nrp, test.prog.img.read32(model.nrp));
      errors++;
    end else if (!done) begin
      $error("%s: no done store within %0d issue cycles", test_name, test.max_cycles);
      errors++;
    end
    errors += check_memory();
    errors += test.measure(mark_cycles, mark_stalls);
    if (errors == 0) $display("PASS %s seed %0d (model alone)", test_name, seed);
    else $display("FAIL %s seed %0d (model alone): %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
