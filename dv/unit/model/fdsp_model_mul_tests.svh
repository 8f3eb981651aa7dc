// .M checks of the model self-test

  localparam string M_VECTOR_FILES[20] = '{
      "mpy4",
      "mpyu4",
      "mpysu4",
      "mpyr8",
      "mpyur8",
      "mpyl8",
      "dotp4",
      "dotp4a",
      "firs4",
      "firs4a",
      "cmpy2",
      "cmpyr4",
      "cmpyr4c",
      "cmatmpy",
      "cmatmpya",
      "cmatmpyr",
      "mpy32l4",
      "mpy32rh4",
      "mpy32f2",
      "mpy32uf2"
  };

  `include "fixtures/mult16_table2.svh"

  function automatic void set_regs(int side, int first, int count, bit [127:0] value);
    for (int r = 0; r < count; r++) model.regs[side][first+r] = value[32*r+:32];
  endfunction

  function automatic bit [127:0] get_regs(int side, int first, int count);
    bit [127:0] value;
    value = 0;
    for (int r = 0; r < count; r++) value[32*r+:32] = model.regs[side][first+r];
    return value;
  endfunction

  // Run one .M instruction through the model: src1 in 4, src2 in 8 (the other
  // side when over_cross is set), dst in 12; returns the destination after landing
  function automatic bit [127:0] run_m(int op, bit side_b, bit over_cross, bit sat, bit upper,
                                       bit [127:0] src1, bit [127:0] src2, bit [127:0] acc,
                                       output bit satf, output int exceptions);
    m_shape_t shape;
    int src_side;
    void'(m_shape(op, shape));
    fresh();
    void'(prog.pkt(rr(op, side_b ? U_M2 : U_M1, 4, upper ? 10 : 8, 12, over_cross)));
    void'(prog.pkt(nop(5)));
    park("park");
    start();
    src_side = side_b ^ over_cross;
    set_regs(side_b, 4, 4, src1);
    set_regs(src_side, 8, 4, src2);
    set_regs(side_b, 12, 4, acc);
    model.lmr = {31'd0, sat};
    run_to(5);
    satf = model.lmr[1];
    exceptions = model.exceptions;
    return get_regs(side_b, 12, shape.dst);
  endfunction

  // ---------------------------------------------------------------------------
  // Vectors of every integer .M instruction
  // ---------------------------------------------------------------------------

  task automatic test_m_vectors();
    string folder;
    string path;
    string line;
    int file;
    int declared;
    int count;
    int total;
    bit [7:0] op;
    bit sat, upper, satf_expected, satf;
    bit [127:0] src1, src2, acc, dst_expected, seen;
    int exceptions;
    $display("model self-test: .M vectors");
    total = 0;
    if (!$value$plusargs("m_vectors=%s", folder)) begin
      errors++;
      $error("no +m_vectors=<folder> given, the .M vectors cannot be read");
      return;
    end
    foreach (M_VECTOR_FILES[index]) begin
      path = {folder, "/", M_VECTOR_FILES[index], ".txt"};
      file = $fopen(path, "r");
      if (file == 0) begin
        errors++;
        $error("cannot open %s", path);
        continue;
      end
      declared = -1;
      count = 0;
      while ($fgets(line, file) > 0) begin
        if (line.len() < 4) continue;
        if (line.substr(0, 1) == "//") begin
          if (declared < 0) void'($sscanf(line, "// %d vectors", declared));
          continue;
        end
        if ($sscanf(
                line,
                "%h %h %h %h %h %h %h %h",
                op,
                sat,
                upper,
                src1,
                src2,
                acc,
                dst_expected,
                satf_expected
            ) != 8) begin
          errors++;
          $error("%s: unparsed line: %s", path, line);
          continue;
        end

        // Alternate the side, and take a pair src2 over the cross path every other time
        seen = run_m(op, count % 2, (count % 4 >= 2) && m_cross_allowed(op), sat, upper, src1,
                     src2, acc, satf, exceptions);
        expect_value($sformatf("%s vector %0d result", M_VECTOR_FILES[index], count), seen,
                     dst_expected);
        expect_value($sformatf("%s vector %0d SATF", M_VECTOR_FILES[index], count), satf,
                     satf_expected);
        expect_value($sformatf("%s vector %0d exceptions", M_VECTOR_FILES[index], count),
                     exceptions, 0);
        count++;
      end
      $fclose(file);
      expect_value($sformatf("%s vectors read", M_VECTOR_FILES[index]), count, declared);
      total += count;
    end
    $display("model self-test: %0d .M vectors", total);
  endtask

  // Only a pair src2 may come over the cross path, and never the FIR window
  function automatic bit m_cross_allowed(int op);
    m_shape_t shape;
    void'(m_shape(op, shape));
    return shape.src2 == 2 && op != OPC_FIRS4 && op != OPC_FIRS4A;
  endfunction

  // Table II mult16 rows as MPYU4 of the low pairs
  task automatic test_mult16_table2();
    bit [31:0] first[$];
    bit [31:0] second[$];
    bit [63:0] product[$];
    bit [127:0] seen;
    bit satf;
    int exceptions;
    $display("model self-test: Table II mult16 rows");
    mult16_table2_rows(first, second, product);
    expect_value("Table II rows", first.size(), 4);
    foreach (first[row]) begin
      for (int sat = 0; sat < 2; sat++) begin
        seen = run_m(OPC_MPYU4, row % 2, sat, sat, 0, 128'(first[row]), 128'(second[row]), '1,
                     satf, exceptions);
        expect_value($sformatf("mult16 row %0d low", row), seen[63:0], product[row]);
        expect_value($sformatf("mult16 row %0d high", row), seen[127:64], 0);
        expect_value($sformatf("mult16 row %0d SATF", row), satf, 0);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Latency, lane mode at issue, flag landing and the accumulator read
  // ---------------------------------------------------------------------------

  task automatic test_m_timing();
    $display("model self-test: .M latency and accumulation");
    fresh();
    // A4:A5 = (-32768, 2, 3, 4), A6:A7 = (-32768, 5, 6, 7) as 16-bit lanes
    void'(prog.pkt(mpy4(U_M1, 4, 6, 8)));
    void'(prog.pkt(rr(OPC_MV, U_L1, 0, 8, 20)));
    void'(prog.pkt(rr(OPC_MV, U_L1, 0, 8, 21)));
    void'(prog.pkt(rr(OPC_MV, U_L1, 0, 8, 22)));
    void'(prog.pkt(rr(OPC_MV, U_L1, 0, 8, 23)));

    // Lane mode as in effect at issue: SAT set from cycle 6 to 7
    void'(prog.pkt(mvc_to(U_S1, CTL_LMR, 1)));
    void'(prog.pkt(mpyr8(U_M1, 4, 4, 24)));
    void'(prog.pkt(mpyr8(U_M2, 4, 4, 24), mvc_to(U_S1, CTL_LMR, 2)));
    void'(prog.pkt(mpyr8(U_M1, 4, 4, 28)));
    void'(prog.pkt(mvc_from(U_S1, CTL_LMR, 3)));
    void'(prog.pkt(mvc_from(U_S1, CTL_LMR, 16)));
    void'(prog.pkt(mvc_from(U_S1, CTL_LMR, 17)));
    void'(prog.pkt(nop(4)));
    park("park");
    start();
    set_regs(0, 4, 4, 128'h0007_0006_0005_8000_0004_0003_0002_8000);
    set_regs(1, 4, 4, 128'h0007_0006_0005_8000_0004_0003_0002_8000);
    model.regs[0][1] = 1;
    model.regs[0][2] = 0;
    model.regs[0][8] = 32'h1111_1111;
    run_to(20);
    expect_value("MPY4 lane 0", model.get(A, 8), 32'h4000_0000);
    expect_value("MPY4 lane 3", model.get(A, 11), 32'd28);
    expect_value("issued 1 later reads the old value", model.get(A, 20), 32'h1111_1111);
    expect_value("issued 3 later reads the old value", model.get(A, 22), 32'h1111_1111);
    expect_value("issued 4 later reads the product", model.get(A, 23), 32'h4000_0000);
    expect_value("MPYR8 saturating", model.get(A, 24), 32'h0000_7FFF);
    expect_value("MPYR8 in the packet of the MVC still saturates", model.get(B, 24),
                 32'h0000_7FFF);
    expect_value("MPYR8 after SAT cleared wraps", model.get(A, 28), 32'h0000_8000);
    expect_value("SATF not yet landed three cycles after", model.get(A, 3), 32'h0);
    expect_value("SATF not yet landed four cycles after", model.get(A, 16), 32'h0);
    expect_value("SATF read by a packet five cycles after", model.get(A, 17), 32'h2);
    expect_value("no exception", model.exceptions, 0);

    // Accumulator read in cycle t+3: sees the MPY4 of cycle 4 and the load of cycle 5
    fresh();
    void'(prog.pkt(ld(LS_W, AM_CST, U_D1, 0, 1, 14), mpy4(U_M1, 4, 6, 12)));
    void'(prog.pkt(nop(1)));
    void'(prog.pkt(dotp4a(U_M1, 4, 4, 12)));
    void'(prog.pkt(dotp4a(U_M1, 4, 4, 12)));
    void'(prog.pkt(dotp4a(U_M1, 4, 4, 12)));
    void'(prog.pkt(nop(5)));
    park("park");
    data.write32('h100, 32'd1000);
    start();
    model.regs[0][1] = 'h100;
    set_regs(0, 4, 4, 128'h0000_0000_0005_0004_0000_0000_0003_0002);
    run_to(12);
    expect_value("chain lane 0", model.get(A, 12), 32'd8 + 3 * 32'd13);
    expect_value("chain lane 1", model.get(A, 13), 32'd15);
    expect_value("chain lane 2", model.get(A, 14), 32'd1000 + 3 * 32'd41);
    expect_value("chain lane 3", model.get(A, 15), 32'd0);
    expect_value("no exception in the chain", model.exceptions, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Undefined .M encodings and the accumulator collision
  // ---------------------------------------------------------------------------

  task automatic m_case(string name, int expected_cause, word_t lead, word_t w0,
                        word_t w1 = NO_INSTR, int gap = 0);
    bit [31:0] addr;
    fresh();
    prog.add_b(U_S1, "main");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    prog.org('h40);
    park("handler");
    prog.org('h100);
    prog.label("main");
    if (lead != NO_INSTR) void'(prog.pkt(lead));
    for (int slot = 0; slot < gap; slot++) void'(prog.pkt(nop(1)));
    addr = prog.pkt(w0, w1);
    park("park");
    start();
    model.regs[0][1] = 1;
    run_to(30);
    if (expected_cause == EXC_NONE) begin
      expect_value({name, ": exceptions"}, model.exceptions, 0);
    end else begin
      expect_value({name, ": exceptions"}, model.exceptions, 1);
      expect_value({name, ": cause"}, model.last_cause, expected_cause);
      expect_value({name, ": EFR causes"}, model.efr[4:0], 64'(1) << expected_cause);
      expect_value({name, ": NRP"}, model.nrp, addr);
    end
  endtask

  task automatic test_m_illegal();
    $display("model self-test: .M encodings and collisions");
    m_case("unlisted .M opcode", EXC_UNDEF, NO_INSTR, rr('h03, U_M1, 0, 0, 0));
    m_case("odd pair", EXC_UNDEF, NO_INSTR, mpy4(U_M1, 5, 6, 8));
    m_case("pair src2 of MPY4 may be 2", EXC_NONE, NO_INSTR, mpy4(U_M1, 4, 2, 8));
    m_case("quad src2 not aligned", EXC_UNDEF, NO_INSTR, mpyr8(U_M2, 4, 6, 8));
    m_case("quad dst not aligned", EXC_UNDEF, NO_INSTR, mpy4(U_M2, 4, 6, 10));
    m_case("CMATMPYR pair dst", EXC_NONE, NO_INSTR, cmatmpyr(U_M1, 4, 6, 10));
    m_case("x with a quad src2", EXC_UNDEF, NO_INSTR, dotp4(U_M1, 4, 8, 12, 1));
    m_case("x with a pair src2", EXC_NONE, NO_INSTR, cmatmpy(U_M1, 4, 6, 12, 1));
    m_case("x on FIRS4 naming the upper pair", EXC_UNDEF, NO_INSTR, firs4(U_M2, 4, 10, 12, 1));
    m_case("x on FIRS4 naming the lower pair", EXC_UNDEF, NO_INSTR, firs4(U_M1, 4, 8, 12, 1));
    m_case("x on FIRS4A", EXC_UNDEF, NO_INSTR, firs4a(U_M1, 4, 10, 12, 1));
    m_case("x on FIRS4A on side B", EXC_UNDEF, NO_INSTR, firs4a(U_M2, 4, 8, 12, 1));
    m_case("FIRS4A without x", EXC_NONE, NO_INSTR, firs4a(U_M2, 4, 10, 12));
    m_case("load landing with a .M result", EXC_COLLISION, ld(LS_W, AM_CST, U_D1, 0, 1, 9),
           mpy4(U_M1, 4, 6, 8));
    m_case("ADD landing with a .M result", EXC_COLLISION, mpy4(U_M1, 4, 6, 8),
           rr(OPC_ADD, U_L1, 1, 1, 11), NO_INSTR, 2);
    m_case("ADD one cycle before the .M result", EXC_NONE, mpy4(U_M1, 4, 6, 8),
           rr(OPC_ADD, U_L1, 1, 1, 11), NO_INSTR, 1);
    m_case("ADD to the quad after DOTP4A", EXC_COLLISION, dotp4a(U_M1, 4, 4, 12),
           rr(OPC_ADD, U_L1, 1, 1, 13));
    m_case("MVK to the quad two after DOTP4A", EXC_COLLISION, dotp4a(U_M1, 4, 4, 12),
           mvk(U_S1, 3, 15), NO_INSTR, 1);
    m_case("lane write landing with FIRS4A", EXC_COLLISION, firs4a(U_M1, 4, 8, 12),
           lane(OPC_ADDV, 16, U_L1, 4, 4, 14), NO_INSTR, 2);
    m_case("base update into the quad after CMATMPYA", EXC_COLLISION, cmatmpya(U_M2, 4, 6, 12),
           ld(LS_W, AM_CST_POST, U_D2, 1, 13, 20));
    m_case("ADD four after DOTP4A", EXC_NONE, dotp4a(U_M1, 4, 4, 12), rr(OPC_ADD, U_L1, 1, 1, 13),
           NO_INSTR, 3);
    m_case("false predicate after DOTP4A", EXC_NONE, dotp4a(U_M1, 4, 4, 12),
           rr(OPC_ADD, U_L1, 1, 1, 13, 0, C_NA1));
    m_case("load into the quad after DOTP4A", EXC_NONE, dotp4a(U_M1, 4, 4, 12),
           ld(LS_W, AM_CST, U_D1, 0, 1, 13));
    m_case("ADD to the other side's quad after DOTP4A", EXC_NONE, dotp4a(U_M1, 4, 4, 12),
           rr(OPC_ADD, U_L2, 1, 1, 13));
    m_case("ADD to the next quad after DOTP4A", EXC_NONE, dotp4a(U_M1, 4, 4, 12),
           rr(OPC_ADD, U_L1, 1, 1, 16));
    m_case("DOTP4A chained on its quad", EXC_NONE, dotp4a(U_M1, 4, 4, 12),
           dotp4a(U_M1, 4, 4, 12));
  endtask
