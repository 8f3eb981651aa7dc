// Undefined encodings and ignored fields

class encodings_test extends fdsp_test;
  localparam bit [31:0] OUT_ADDR = 32'h0000_5000;
  localparam bit [31:0] VALUE_A3 = 32'h1234_5678;
  localparam bit [31:0] VALUE_B4 = 32'h0F0F_0001;
  localparam bit [31:0] VALUE_A9 = 32'h0000_1000;
  localparam bit [31:0] VALUE_A10 = 32'h0000_0100;
  localparam bit [31:0] VALUE_A13 = 32'h1357_9BDF;
  localparam bit [31:0] RETURN_ADDR = 32'h0000_0800;

  int word_count = 0;
  int compact_count = 0;

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
    record_exceptions = 1'b1;
  endfunction

  // One 32-bit instruction alone in its packet, expected to be undefined
  function void undefined_word(string what, word_t w);
    bit [31:0] addr;
    addr = prog.pkt(w);
    expect_exception(addr, 4, CAUSE_UNDEFINED);
    word_count++;
    $display("[%s] undefined at %h: %s", name, addr, what);
  endfunction

  // Fields that no rule allows
  function void undefined_words();
    undefined_word("NOP 0", nop(0));
    undefined_word("NOP on side B", raw(C_NONE, 0, 0, 1, 0, 'h00, 0, 1));
    undefined_word("NOP with a dst", raw(C_NONE, 1, 0, 1, 0, 'h00, 0, 0));
    undefined_word("op 00 on .S", raw(C_NONE, 0, 0, 1, 0, 'h00, 1, 0));
    undefined_word("op 06 on .L", raw(C_NONE, 3, 0, 0, 0, 'h06, 0, 0));
    undefined_word("op 3D, no CMPLTUK", raw(C_NONE, 3, 4, 1, 0, 'h3D, 0, 0));
    undefined_word("B reg on .L", rr(OPC_BREG, U_L1, 0, 3, 0));
    undefined_word("MVK with creg 0 and z 1", mvk(U_S1, 5, 3, 1));
    undefined_word("MVC from with x", mvc_from(U_S1, CTL_CSR, 3) | word_t'(1 << 12));
    undefined_word("MVC to control register 13", mvc_to(U_S1, 13, 3));
    undefined_word("B IRP with src2", birp(U_S1) | word_t'(3 << 18));
    undefined_word("B NRP with x", bnrp(U_S2) | word_t'(1 << 12));
    undefined_word("B reg with dst", breg(U_S1, 3) | word_t'(1 << 23));
    undefined_word("INTSP with src1", rr(OPC_INTSP, U_L1, 1, 3, 4));
    undefined_word("FADD2 with an odd src1", fadd2(U_S1, 1, 2, 4));
    undefined_word("MVD with src1", rr(OPC_MVD, U_L2, 2, 2, 4));
    undefined_word("UNPKLU with an odd dst", rr(OPC_UNPKLU, U_S2, 0, 2, 5));
    undefined_word("SHLV with an odd dst", lane(OPC_SHLV, 16, U_L1, 3, 2, 5));
    undefined_word("ADDV with an odd src1", lane(OPC_ADDV, 8, U_L1, 3, 2, 4));
    undefined_word("MPYR8 with x", mpyr8(U_M1, 0, 4, 8, 1'b1));
    undefined_word("FMPY4 with x", fmpy4(U_M2, 0, 4, 8, 1'b1));
    undefined_word("FIRS4 with an odd src2", firs4(U_M1, 0, 3, 8));
    undefined_word("MPY4 with dst off a quad", mpy4(U_M2, 0, 2, 6));
    undefined_word("CMATMPYR with an odd dst", cmatmpyr(U_M2, 0, 2, 5));
    undefined_word(".M op 03", rr('h03, U_M1, 0, 2, 4));
    undefined_word(".D op 05", rr('h05, U_D1, 3, 4, 5));
    undefined_word("DADD with x", rr(OPC_DADD, U_D2, 3, 4, 5, 1'b1));
    undefined_word("DMV with src1", rr(OPC_DMV, U_D1, 3, 4, 5));
    undefined_word("store of type HU", st(LS_HU, AM_CST, U_D1, 0, 20, 3));
    undefined_word("LDDW to an odd pair", ld(LS_DW, AM_CST, U_D1, 0, 20, 3));
    undefined_word("STNDW from an odd pair", st(LS_NDW, AM_REG, U_D2, 1, 20, 3));
    undefined_word("load with mode 7", ld(LS_W, 7, U_D1, 0, 20, 3));
  endfunction

  // Compact halves that expand to an undefined encoding; each high half is a legal NOP 1
  function void undefined_compact(string what, half_t h);
    bit [31:0] addr;
    addr = prog.fp_pair(h, 1'b0, c_nop(1), 1'b0);
    expect_exception(addr, 2, CAUSE_UNDEFINED);
    compact_count++;
    $display("[%s] undefined compact at %h: %s", name, addr, what);
  endfunction

  function void undefined_halves();
    bit [31:0] addr;
    prog.align_fp();
    prog.fp_begin();
    undefined_compact("form 14", c_raw(14, 'h000));
    undefined_compact("form 15", c_raw(15, 'h7FF));
    undefined_compact("NOP with bit 3", c_raw(CF_NOP, 'h008));
    undefined_compact("NOP with the side bit", c_raw(CF_NOP, 'h800));
    undefined_compact("LDDW to an odd ra", c_lddw(0, 3, 4, 0));
    undefined_compact("STDW from an odd ra", c_stdw(1, 5, 4, 1));
    prog.fp_end();

    // Reserved header bits make both halves undefined, but not the 32-bit words
    prog.fp_begin(1'b0, 0, 1'b0, 2);
    addr = prog.fp_pair(c_add(0, 1'b0, 1, 2), 1'b0, c_mvk(1, 3, 5), 1'b0);
    expect_exception(addr, 2, CAUSE_UNDEFINED);
    expect_exception(addr + 2, 2, CAUSE_UNDEFINED);
    compact_count += 2;
    $display("[%s] undefined compact at %h and %h: reserved header bits", name, addr, addr + 2);
    prog.fp_end();

    // The compact branch takes a reserved predicate from the header
    prog.fp_begin(1'b0, 0, 1'b1);
    undefined_compact("B with bcreg 0 and bz 1", c_b(0, 0));
    prog.fp_end();
    prog.fp_begin(1'b0, 7, 1'b0);
    undefined_compact("B with bcreg 7", c_b(1, 0));
    prog.fp_end();
  endfunction

  // A branch to the header word of a fetch packet whose layout marks no compact word
  function void zero_layout_header_branch();
    bit [31:0] base;
    prog.add_b(U_S1, "zero_layout_header");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    prog.align_fp();
    base = prog.here();
    prog.fp_begin();
    prog.fp_end();
    prog.label_at("zero_layout_header", base + 28);
    expect_exception(base + 28, 4, CAUSE_UNDEFINED);
    $display("[%s] undefined at %h: branch to the header word of layout 0", name, base + 28);
  endfunction

  // Fields that the rules ignore, checked by the values written
  function void ignored_fields();
    constant_pair(3, VALUE_A3, 4, VALUE_B4);
    constant(U_S1, 9, VALUE_A9);
    constant(U_S1, 10, VALUE_A10);
    constant(U_S1, 20, OUT_ADDR);

    // Move with a src1 field, constant with bit 12 beside a cross-path read
    void'(prog.pkt(rr(OPC_MV, U_L1, 7, 3, 8)));
    void'(prog.pkt(mvk(U_S1, 'h1020, 11), rr(OPC_ADD, U_L1, 3, 4, 12, 1'b1)));

    // Compact ADD and DADDK with their low bits set
    prog.align_fp();
    prog.fp_begin();
    void'(prog.fp_pair(c_add(0, 1'b0, 9, 3) | half_t'(3), 1'b0, c_daddk(0, 10, -3) | half_t'(3),
                       1'b0));
    prog.fp_end();

    // Store the results
    for (int index = 0; index < 5; index++)
    void'(prog.pkt(st(LS_W, AM_CST, U_D1, index, 20, 8 + index)));
    expect_word("MV ignores src1", OUT_ADDR, VALUE_A3);
    expect_word("compact ADD ignores bits 1:0", OUT_ADDR + 4, VALUE_A9 + VALUE_A3);
    expect_word("compact DADDK ignores bits 1:0", OUT_ADDR + 8, VALUE_A10 - 3);
    expect_word("MVK keeps bit 12 in its constant", OUT_ADDR + 12, 32'h0000_1020);
    expect_word("ADD over the cross path beside MVK", OUT_ADDR + 16, VALUE_A3 + VALUE_B4);
  endfunction

  // A return takes a predicate like any branch; the taken one skips the MVK
  function void predicated_return();
    constant(U_S1, 1, 1);
    constant(U_S1, 13, VALUE_A13);
    constant(U_S1, 5, RETURN_ADDR);
    void'(prog.pkt(mvc_to(U_S1, CTL_IRP, 5)));
    void'(prog.pkt(birp(U_S2, C_NA1)));
    void'(prog.pkt(birp(U_S2, C_A1)));
    void'(prog.pkt(nop(5)));
    void'(prog.pkt(mvk(U_S1, 'h0BAD, 13)));
    if (prog.here() > RETURN_ADDR) $error("%s: program reaches past the return address", name);
    prog.org(RETURN_ADDR);
    void'(prog.pkt(st(LS_W, AM_CST, U_D1, 5, 20, 13)));
    expect_word("predicated B IRP", OUT_ADDR + 20, VALUE_A13);
  endfunction

  virtual function void build();
    prologue();
    ignored_fields();
    undefined_words();
    undefined_halves();
    zero_layout_header_branch();
    predicated_return();
    $display("[%s] %0d undefined words, %0d undefined compact halves, 6 legal-encoding results",
             name, word_count, compact_count);
    epilogue();
  endfunction

  virtual function int check(fdsp_image final_data);
    return check_exception_log(final_data);
  endfunction
endclass

function automatic fdsp_test create_encoding_test(string name, int unsigned seed);
  fdsp_test test;
  case (name)
    "encodings": begin
      encodings_test created = new(name, seed);
      test = created;
    end
    default: test = null;
  endcase
  return test;
endfunction
