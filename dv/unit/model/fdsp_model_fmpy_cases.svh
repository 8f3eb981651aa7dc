// Binary32 .M cases of the model self-test

  localparam bit [31:0] FP_ONE = 32'h3F80_0000;
  localparam bit [31:0] FMPY_OLD = 32'h1111_1111;

  function automatic void expect_quad(string what, bit [127:0] seen, bit [127:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("%s: expected %h, seen %h", what, expected, seen);
    end
  endfunction

  // Run one FMPY4 or FCMPY from cycle 0 with FPCR holding mode: src1 in 4, src2
  // in 8 (the other side when over_cross is set), dst in 12. FPCR is read by the
  // packets of cycles 4 and 5, the first lane of dst by those of cycles 3 and 4.
  function automatic void run_fp_m(int op, bit side_b, bit over_cross, int mode, bit [127:0] src1,
                                   bit [127:0] src2, output bit [127:0] result,
                                   output bit [31:0] fpcr_before, output bit [31:0] fpcr_after,
                                   output bit [31:0] lane_before, output bit [31:0] lane_after,
                                   output int exceptions);
    int m_unit;
    int s_unit;
    int l_unit;
    m_unit = side_b ? U_M2 : U_M1;
    s_unit = side_b ? U_S2 : U_S1;
    l_unit = side_b ? U_L2 : U_L1;
    fresh();
    void'(prog.pkt(rr(op, m_unit, 4, 8, 12, over_cross)));
    void'(prog.pkt(nop(2)));
    void'(prog.pkt(rr(OPC_MV, l_unit, 0, 12, 22)));
    void'(prog.pkt(mvc_from(s_unit, CTL_FPCR, 20), rr(OPC_MV, l_unit, 0, 12, 23)));
    void'(prog.pkt(mvc_from(s_unit, CTL_FPCR, 21)));
    void'(prog.pkt(nop(1)));
    park("park");
    start();
    set_regs(side_b, 4, 4, src1);
    set_regs(side_b ^ over_cross, 8, 4, src2);
    set_regs(side_b, 12, 4, {4{FMPY_OLD}});
    model.fpcr = 32'(mode);
    run_to(6);
    result = get_regs(side_b, 12, 4);
    fpcr_before = model.get(side_b, 20);
    fpcr_after = model.get(side_b, 21);
    lane_before = model.get(side_b, 22);
    lane_after = model.get(side_b, 23);
    exceptions = model.exceptions;
  endfunction

  // Compare one run with a vector, reporting the first ten mismatches
  function automatic void check_fp_m(string label, int index, int mode, bit [127:0] expected,
                                     bit [3:0] flags, bit [127:0] result, bit [31:0] fpcr_before,
                                     bit [31:0] fpcr_after, bit [31:0] lane_before,
                                     bit [31:0] lane_after, int exceptions, ref int failures);
    bit [31:0] fpcr_expected;
    fpcr_expected = {24'd0, flags, 2'd0, 2'(mode)};
    checks++;
    if (result !== expected || fpcr_after !== fpcr_expected || fpcr_before !== 32'(mode) ||
        lane_before !== FMPY_OLD || lane_after !== expected[31:0] || exceptions != 0) begin
      errors++;
      failures++;
      if (failures <= 10)
        $error("%s vector %0d mode %0d: expected %h FPCR %h, seen %h FPCR %h (%h one cycle earlier), lane 0 %h then %h, %0d exceptions",
               label, index, mode, expected, fpcr_expected, result, fpcr_after, fpcr_before,
               lane_before, lane_after, exceptions);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // FMPY4 and FCMPY against the softfloat vectors
  // ---------------------------------------------------------------------------

  // Each FMUL vector in lane index % 4 of an FMPY4, the other lanes 1.0 * 1.0,
  // so that the flags are the vector's own
  task automatic test_fmpy4_vectors();
    fdsp_fp_vectors_pkg::fp_vector_t vectors[$];
    bit [127:0] src1, src2, expected, result;
    bit [31:0] fpcr_before, fpcr_after, lane_before, lane_after;
    int exceptions;
    int lane;
    int count;
    int failures = 0;
    $display("model self-test: FMPY4 decode with the fmul vectors");
    count = fdsp_fp_vectors_pkg::fp_vectors_read(fdsp_fp_vectors_pkg::FP_FMUL, vectors);
    foreach (vectors[index]) begin
      lane = index % 4;
      src1 = {4{FP_ONE}};
      src2 = {4{FP_ONE}};
      expected = {4{FP_ONE}};
      src1[32*lane+:32] = vectors[index].a[31:0];
      src2[32*lane+:32] = vectors[index].b[31:0];
      expected[32*lane+:32] = vectors[index].result[31:0];
      run_fp_m(OPC_FMPY4, (index / 4) % 2, 1'b0, vectors[index].mode, src1, src2, result,
               fpcr_before, fpcr_after, lane_before, lane_after, exceptions);
      check_fp_m("fmul", index, vectors[index].mode, expected, vectors[index].flags, result,
                 fpcr_before, fpcr_after, lane_before, lane_after, exceptions, failures);
    end
    $display("model self-test: FMPY4, %0d vectors, %0d failed", count, failures);
    if (count == 0) begin
      errors++;
      $error("fmul: no vectors read");
    end
  endtask

  // Each FCMPY vector on alternating sides, src2 over the cross path every other time
  task automatic test_fcmpy_vectors();
    fdsp_fp_vectors_pkg::fp_vector_t vectors[$];
    bit [127:0] result;
    bit [31:0] fpcr_before, fpcr_after, lane_before, lane_after;
    int exceptions;
    int count;
    int failures = 0;
    $display("model self-test: FCMPY decode with the fcmpy vectors");
    count = fdsp_fp_vectors_pkg::fp_vectors_read(fdsp_fp_vectors_pkg::FP_FCMPY, vectors);
    foreach (vectors[index]) begin
      run_fp_m(OPC_FCMPY, index % 2, (index / 2) % 2, vectors[index].mode,
               128'(vectors[index].a), 128'(vectors[index].b), result, fpcr_before, fpcr_after,
               lane_before, lane_after, exceptions);
      check_fp_m("fcmpy", index, vectors[index].mode, vectors[index].result,
                 vectors[index].flags, result, fpcr_before, fpcr_after, lane_before, lane_after,
                 exceptions, failures);
    end
    $display("model self-test: FCMPY, %0d vectors, %0d failed", count, failures);
    if (count == 0) begin
      errors++;
      $error("fcmpy: no vectors read");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Rounding mode at issue, flag landing, predicate and encodings
  // ---------------------------------------------------------------------------

  task automatic test_fmpy_timing();
    $display("model self-test: FMPY4 rounding mode, flags and predicate");
    fresh();

    // Cycle 1: the MVC in the packet of the first FMPY4 is seen from cycle 2 on
    void'(prog.pkt(mvk(U_S2, 1, 1)));
    void'(prog.pkt(mvc_to(U_S2, CTL_FPCR, 1), fmpy4(U_M1, 4, 8, 12)));
    void'(prog.pkt(fmpy4(U_M2, 4, 8, 12)));
    void'(prog.pkt(mvc_from(U_S1, CTL_FPCR, 20)));
    void'(prog.pkt(mvc_from(U_S1, CTL_FPCR, 21), rr(OPC_MV, U_L1, 0, 12, 23)));
    void'(prog.pkt(mvc_from(U_S1, CTL_FPCR, 27)));

    // Cycle 6: the flags of cycle 1 are read, and an MVC clear lands with those of cycle 2
    void'(prog.pkt(mvc_from(U_S1, CTL_FPCR, 22), mvc_to(U_S2, CTL_FPCR, 2),
                   rr(OPC_MV, U_L1, 0, 12, 24)));
    void'(prog.pkt(mvc_from(U_S1, CTL_FPCR, 25)));

    // Cycle 8: a false predicate raises no flag and writes nothing
    void'(prog.pkt(mvc_to(U_S2, CTL_FPCR, 2)));
    void'(prog.pkt(fmpy4(U_M1, 4, 8, 16, 1'b0, C_A0)));
    void'(prog.pkt(nop(3)));
    void'(prog.pkt(mvc_from(U_S1, CTL_FPCR, 26)));
    void'(prog.pkt(nop(1)));
    park("park");
    start();

    // 1.5 * (1 + 2^-23) is a tie, 2^-126 * 0.5 an exact subnormal, max * 2 overflows
    for (int side = 0; side < 2; side++) begin
      set_regs(side, 4, 4, {32'h7F7F_FFFF, 32'h4040_0000, 32'h0080_0000, 32'h3FC0_0000});
      set_regs(side, 8, 4, {32'h4000_0000, 32'h8000_0000, 32'h3F00_0000, 32'h3F80_0001});
      set_regs(side, 12, 4, {4{FMPY_OLD}});
      set_regs(side, 16, 4, {4{FMPY_OLD}});
    end
    model.regs[0][0] = 0;
    model.regs[1][2] = 0;
    run_to(15);
    expect_quad("FMPY4 to nearest even", get_regs(A, 12, 4),
                 {32'h7F80_0000, 32'h8000_0000, 32'h0040_0000, 32'h3FC0_0002});
    expect_quad("FMPY4 toward zero after the MVC", get_regs(B, 12, 4),
                 {32'h7F7F_FFFF, 32'h8000_0000, 32'h0040_0000, 32'h3FC0_0001});
    expect_value("FPCR two cycles after issue", model.get(A, 20), 'h01);
    expect_value("FPCR three cycles after issue", model.get(A, 21), 'h01);
    expect_value("FPCR four cycles after issue", model.get(A, 27), 'h01);
    expect_value("FPCR with overflow and inexact five cycles after issue", model.get(A, 22),
                 'hA1);
    expect_value("MVC clear ORed with the landing flags", model.get(A, 25), 'hA0);
    expect_value("issued 3 later reads the old lane", model.get(A, 23), FMPY_OLD);
    expect_value("issued 5 later reads the product", model.get(A, 24), 'h3FC0_0002);
    expect_value("no flag from a false predicate", model.get(A, 26), 'h00);
    expect_quad("no write from a false predicate", get_regs(A, 16, 4), {4{FMPY_OLD}});
    expect_value("no exception", model.exceptions, 0);
  endtask

  task automatic test_fmpy_illegal();
    $display("model self-test: FMPY4 and FCMPY encodings and collisions");
    m_case("x on FMPY4", EXC_UNDEF, NO_INSTR, fmpy4(U_M1, 4, 8, 12, 1'b1));
    m_case("x on FCMPY", EXC_NONE, NO_INSTR, fcmpy(U_M2, 4, 6, 12, 1'b1));
    m_case("FMPY4 src1 not a quad", EXC_UNDEF, NO_INSTR, fmpy4(U_M1, 6, 8, 12));
    m_case("FMPY4 src2 not a quad", EXC_UNDEF, NO_INSTR, fmpy4(U_M2, 4, 10, 12));
    m_case("FCMPY odd src1", EXC_UNDEF, NO_INSTR, fcmpy(U_M1, 5, 6, 12));
    m_case("FCMPY dst not a quad", EXC_UNDEF, NO_INSTR, fcmpy(U_M1, 4, 6, 10));
    m_case("ADD landing with an FMPY4 result", EXC_COLLISION, fmpy4(U_M1, 4, 8, 8),
           rr(OPC_ADD, U_L1, 1, 1, 11), NO_INSTR, 2);
    m_case("FADD2 and FCMPY landing on one register", EXC_COLLISION, NO_INSTR,
           fcmpy(U_M1, 4, 6, 8), fadd2(U_L1, 4, 6, 10));
  endtask
