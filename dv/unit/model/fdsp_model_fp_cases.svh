// Binary32 and circular addressing cases of the model self-test

  // ---------------------------------------------------------------------------
  // Binary32 arithmetic against the softfloat vectors
  // ---------------------------------------------------------------------------

  function automatic void fp_vector_file(fdsp_fp_vectors_pkg::fp_operation_e operation,
                                         string label);
    fdsp_fp_vectors_pkg::fp_vector_t vectors[$];
    bit [127:0] seen;
    bit [3:0] flags;
    int count;
    int failures = 0;
    count = fdsp_fp_vectors_pkg::fp_vectors_read(operation, vectors);
    foreach (vectors[i]) begin
      flags = 0;
      case (operation)
        fdsp_fp_vectors_pkg::FP_FADD:
        seen = 128'(fp_add(vectors[i].a[31:0], vectors[i].b[31:0], 1'b0, vectors[i].mode, flags));
        fdsp_fp_vectors_pkg::FP_FSUB:
        seen = 128'(fp_add(vectors[i].a[31:0], vectors[i].b[31:0], 1'b1, vectors[i].mode, flags));
        fdsp_fp_vectors_pkg::FP_INTSP:
        seen = 128'(fp_from_int(vectors[i].a[31:0], vectors[i].mode, flags));
        fdsp_fp_vectors_pkg::FP_SPINT:
        seen = 128'(fp_to_int(vectors[i].a[31:0], vectors[i].mode, flags));
        fdsp_fp_vectors_pkg::FP_FMUL:
        seen = 128'(fp_mul(vectors[i].a[31:0], vectors[i].b[31:0], vectors[i].mode, flags));
        default: seen = fp_complex_mul(vectors[i].a, vectors[i].b, vectors[i].mode, flags);
      endcase
      checks++;
      if (seen !== vectors[i].result || flags !== vectors[i].flags) begin
        errors++;
        failures++;
        if (failures <= 10)
          $error("%s vector %0d mode %0d a %h b %h: expected %h flags %h, seen %h flags %h", label,
                 i, vectors[i].mode, vectors[i].a, vectors[i].b, vectors[i].result,
                 vectors[i].flags, seen, flags);
      end
    end
    $display("model self-test: %s, %0d vectors, %0d failed", label, count, failures);
    if (count == 0) begin
      errors++;
      $error("%s: no vectors read", label);
    end
  endfunction

  task automatic test_fp_vectors();
    $display("model self-test: binary32 vectors");
    fp_vector_file(fdsp_fp_vectors_pkg::FP_FADD, "fadd");
    fp_vector_file(fdsp_fp_vectors_pkg::FP_FSUB, "fsub");
    fp_vector_file(fdsp_fp_vectors_pkg::FP_INTSP, "intsp");
    fp_vector_file(fdsp_fp_vectors_pkg::FP_SPINT, "spint");
    fp_vector_file(fdsp_fp_vectors_pkg::FP_FMUL, "fmul");
    fp_vector_file(fdsp_fp_vectors_pkg::FP_FCMPY, "fcmpy");
  endtask

  // ---------------------------------------------------------------------------
  // Binary32 instructions in the model: latency, rounding mode at issue, FPCR
  // ---------------------------------------------------------------------------

  task automatic test_fp_pipeline();
    $display("model self-test: binary32 instructions and FPCR");
    fresh();

    // A4:A5 = (1.0, 3.0), B6:B7 = (2^-24, -3.0), A9 = 1.5, B8 = 7
    void'(prog.pkt(mvk(U_S1, 0, 4), mvk(U_S2, 0, 6)));
    void'(prog.pkt(mvkh(U_S1, 'h3F80, 4), mvkh(U_S2, 'h3380, 6)));
    void'(prog.pkt(mvk(U_S1, 0, 5), mvk(U_S2, 0, 7)));
    void'(prog.pkt(mvkh(U_S1, 'h4040, 5), mvkh(U_S2, 'hC040, 7)));
    void'(prog.pkt(mvk(U_S1, 0, 9), mvk(U_S2, 7, 8)));
    void'(prog.pkt(mvkh(U_S1, 'h3FC0, 9), mvk(U_S2, 3, 1)));

    // Cycle 6: toward positive from cycle 7, then 1 + 2^-24 and -3 + 3
    void'(prog.pkt(mvc_to(U_S2, CTL_FPCR, 1), rk(OPC_DADDK, U_D2, 1, 2, 2)));
    void'(prog.pkt(fadd2(U_L1, 4, 6, 10, 1'b1)));
    void'(prog.pkt(mvc_from(U_S1, CTL_FPCR, 12), rr(OPC_MV, U_L2, 0, 10, 13, 1'b1)));
    void'(prog.pkt(nop(1)));
    void'(prog.pkt(mvc_from(U_S1, CTL_FPCR, 14)));
    void'(prog.pkt(mvc_from(U_S1, CTL_FPCR, 15), rr(OPC_MV, U_L1, 0, 10, 16)));

    // Cycle 12: the flags land, then conversions toward zero
    void'(prog.pkt(mvc_to(U_S2, CTL_FPCR, 2), mvc_from(U_S1, CTL_FPCR, 24)));
    void'(prog.pkt(spint(U_S1, 9, 17), intsp(U_L2, 8, 18)));
    void'(prog.pkt(mvk(U_S2, 0, 19)));
    void'(prog.pkt(nop(2)));

    // Cycle 17: an MVC that clears FPCR lands with the inexact flag, which stays
    void'(prog.pkt(mvc_to(U_S2, CTL_FPCR, 19)));
    void'(prog.pkt(mvc_from(U_S1, CTL_FPCR, 20)));

    // Cycle 19: 1 - 1 and 3 - 3 toward negative are -0
    void'(prog.pkt(mvk(U_S2, 2, 19)));
    void'(prog.pkt(mvc_to(U_S2, CTL_FPCR, 19)));
    void'(prog.pkt(fsub2(U_S1, 4, 4, 22)));
    park("park");
    start();

    run_to(9);
    expect_value("B13 reads the old A10 before latency 4", model.get(B, 13), 0);
    expect_value("FPCR before the flags land", model.get(A, 12), 3);
    run_to(12);
    expect_value("FPCR three cycles after issue", model.get(A, 14), 3);
    expect_value("FPCR four cycles after issue, one before the flags land", model.get(A, 15), 3);
    expect_value("lane 0: 1 + 2^-24 toward positive", model.get(A, 16), 'h3F80_0001);
    expect_value("lane 1: -3 + 3 toward positive", model.get(A, 11), 0);
    run_to(19);
    expect_value("FPCR with inexact five cycles after issue", model.get(A, 24), 'h83);
    expect_value("SPINT 1.5 toward zero", model.get(A, 17), 1);
    expect_value("INTSP 7", model.get(B, 18), 'h40E0_0000);
    expect_value("MVC clear ORed with the landing inexact flag", model.get(A, 20), 'h80);
    run_to(25);
    expect_value("1 - 1 toward negative", model.get(A, 22), 'h8000_0000);
    expect_value("3 - 3 toward negative", model.get(A, 23), 'h8000_0000);
    expect_value("no flag from an exact cancellation", model.fpcr, 'h2);
    expect_value("no exception", model.exceptions, 0);

    illegal_case("FADD2 odd destination", EXC_UNDEF, fadd2(U_L1, 4, 6, 11));
    illegal_case("FSUB2 odd src1", EXC_UNDEF, fsub2(U_S2, 5, 6, 10));
    illegal_case("SPINT with src1", EXC_UNDEF, rr(OPC_SPINT, U_L1, 1, 2, 3));
    illegal_case("MVC to register 12", EXC_UNDEF, mvc_to(U_S1, 12, 1));
    fp_collision_case();
  endtask

  // An ADD issued three cycles after an FADD2 lands with it on A11
  task automatic fp_collision_case();
    fresh();
    prog.add_b(U_S1, "main");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    prog.org('h40);
    park("handler");
    prog.org('h100);
    prog.label("main");
    void'(prog.pkt(fadd2(U_L1, 4, 6, 10)));
    void'(prog.pkt(nop(2)));
    void'(prog.pkt(rr(OPC_ADD, U_S1, 1, 2, 11)));
    void'(prog.pkt(rr(OPC_ADD, U_S1, 1, 2, 12)));
    park("park");
    start();
    run_to(30);
    expect_value("FADD2 and ADD landing together: exceptions", model.exceptions, 1);
    expect_value("FADD2 and ADD landing together: cause", model.last_cause, EXC_COLLISION);
    expect_value("FADD2 and ADD landing together: NRP", model.nrp, 'h108);
  endtask

  // ---------------------------------------------------------------------------
  // Circular addressing: small block encodings and block-end straddles
  // ---------------------------------------------------------------------------

  // Load the block field, then run loads through A6 (BK0) and B5 (BK1)
  task automatic circular_block_case(int field, int block_bytes);
    bit [31:0] amr_value;
    bit [63:0] expected;
    bit [31:0] base_a;
    bit [31:0] base_b;
    store_xfer_t xfer;
    string label;
    label = $sformatf("block field %0d", field);
    fresh();
    for (int index = 0; index < 64; index++) data.write8('h1000 + index, 8'(index));

    // A6 circular on BK0, A7 linear by mode 3, B5 circular on BK1
    amr_value = (1 << 4) | (3 << 6) | (2 << 10) | (field << 16) | (field << 21);
    base_a = 'h1000 + 32'(block_bytes - 2);
    base_b = 'h1000 + 32'(block_bytes - 3);
    void'(prog.pkt(mvk(U_S1, int'(amr_value[15:0]), 1)));
    void'(prog.pkt(mvkh(U_S1, int'(amr_value[31:16]), 1)));
    void'(prog.pkt(mvc_to(U_S1, CTL_AMR, 1), mvk(U_S2, int'(base_b), 5)));
    void'(prog.pkt(mvk(U_S1, int'(base_a), 6), mvk(U_S2, -1, 9)));
    void'(prog.pkt(mvk(U_S1, int'(base_a), 7), mvkh(U_S2, 'h1122, 9)));
    // Cycle 5
    void'(prog.pkt(ld(LS_NDW, AM_CST, U_D1, 0, 6, 10), ld(LS_NW, AM_CST, U_D2, 0, 5, 10)));
    void'(prog.pkt(ld(LS_NDW, AM_CST, U_D1, 0, 7, 12), ld(LS_W, AM_CST_POST, U_D2, 1, 5, 11)));
    void'(prog.pkt(ld(LS_W, AM_CST_PRE, U_D1, 1, 6, 14)));
    void'(prog.pkt(st(LS_NW, AM_CST, U_D1, -1, 6, 9, 1'b1)));
    void'(prog.pkt(st(LS_NDW, AM_CST, U_D2, -1, 5, 8)));
    void'(prog.pkt(nop(5)));
    park("park");
    start();
    run_to(16);

    // A non-aligned doubleword from 2 bytes below the block end wraps to the block start
    for (int k = 0; k < 8; k++) expected[8*k+:8] = 8'((block_bytes - 2 + k) % block_bytes);
    expect_value({label, ": LDNDW straddling the block end"}, {model.get(A, 11), model.get(A, 10)},
                 expected);
    for (int k = 0; k < 8; k++) expected[8*k+:8] = 8'(block_bytes - 2 + k);
    expect_value({label, ": mode 3 is linear"}, {model.get(A, 13), model.get(A, 12)}, expected);
    for (int k = 0; k < 4; k++) expected[8*k+:8] = 8'((block_bytes - 3 + k) % block_bytes);
    expect_value({label, ": LDNW on BK1 wraps"}, model.get(B, 10), expected[31:0]);
    expect_value({label, ": post-increment base wraps"}, model.get(B, 5), 'h1001);
    expect_value({label, ": LDW from the wrapped pre-increment"}, model.get(A, 14), 'h0302_0100);
    expect_value({label, ": pre-increment base wraps"}, model.get(A, 6), 'h1002);

    // STNW from 2 bytes below the block end: two bytes, then two at the block start
    expect_value({label, ": store transfers on A"}, model.stores[0].size(), 2);
    if (model.stores[0].size() == 2) begin
      xfer = model.stores[0].pop_front();
      expect_value({label, ": STNW first transfer up to the block end"}, {xfer.addr, 3'b000},
                   'h1000 + block_bytes - 8);
      expect_value({label, ": STNW first transfer enables and data"}, {xfer.be, xfer.data[63:48]},
                   {8'hC0, 16'hFFFF});
      xfer = model.stores[0].pop_front();
      expect_value({label, ": STNW second transfer at the block start"}, {xfer.addr, 3'b000},
                   'h1000);
      expect_value({label, ": STNW second transfer enables and data"}, {xfer.be, xfer.data[15:0]},
                   {8'h03, 16'h1122});
    end

    // STNDW from 7 bytes below the block end: the last byte goes to the block start
    expect_value({label, ": store transfers on B"}, model.stores[1].size(), 2);
    if (model.stores[1].size() == 2) begin
      xfer = model.stores[1].pop_front();
      expect_value({label, ": STNDW first transfer"}, {xfer.addr, 3'b000},
                   'h1000 + block_bytes - 8);
      expect_value({label, ": STNDW first transfer enables and data"}, {xfer.be, xfer.data[63:56]},
                   {8'hFE, 8'h22});
      xfer = model.stores[1].pop_front();
      expect_value({label, ": STNDW second transfer at the block start"}, {xfer.addr, 3'b000},
                   'h1000);
      expect_value({label, ": STNDW second transfer enables and data"}, {xfer.be, xfer.data[7:0]},
                   {8'h01, 8'h11});
    end
  endtask

  task automatic test_circular_blocks();
    $display("model self-test: circular block encodings");
    for (int field = 0; field <= 2; field++) circular_block_case(field, 8);
    circular_block_case(3, 16);
    circular_block_case(4, 32);
  endtask
