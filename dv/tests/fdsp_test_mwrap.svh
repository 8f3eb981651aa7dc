// .M products whose partial products are large and of mixed sign

// Every pair of a value list through the 32x32 and binary32 multiplies, on both .M units
class m_wrap_test extends fdsp_test;
  localparam bit [31:0] OPERAND_ADDR[2] = '{32'h0002_0000, 32'h0003_0000};
  localparam bit [31:0] OUT_ADDR[2] = '{32'h0004_0000, 32'h0005_0000};
  localparam bit [31:0] HIGH_ADDR = 32'h0001_0000;

  bit [31:0] operand_next[2] = OPERAND_ADDR;
  int steps = 0;

  // Integer operands: the 17-bit halves of each are at their extremes
  bit [31:0] integers[$] = '{
      32'h8000_0000, 32'h7FFF_FFFF, 32'hFFFF_FFFF, 32'h0001_8000, 32'hFFFF_8000,
      32'h0000_8000, 32'h0000_FFFF, 32'hFFFF_0000, 32'h0001_7FFF, 32'h7FFF_8000,
      32'h8000_7FFF, 32'h8000_FFFF, 32'h0001_0000, 32'hFFFE_7FFF, 32'h0000_0001,
      32'h5555_5555, 32'hAAAA_AAAA
  };

  // Binary32 operands: significands of all ones, one ulp above 1, split-point patterns
  bit [31:0] floats[$] = '{
      32'h3FFF_FFFF, 32'hBFFF_FFFF, 32'h3F80_0001, 32'hBF80_0001, 32'h3FFF_8000,
      32'h3F80_FFFF, 32'hBFC0_FFFF, 32'h00FF_FFFF, 32'h807F_FFFF, 32'h3F7F_FFFF,
      32'h4B7F_FFFF, 32'hCB00_0001, 32'h7F7F_FFFF, 32'h0001_8000, 32'h8000_0000,
      32'h3F80_0000
  };

  function new(string test_name, int unsigned test_seed);
    super.new(test_name, test_seed);
  endfunction

  // Place four lanes of each operand of one side where its loads will read them
  function void place(int side, bit [31:0] first[4], bit [31:0] second[4]);
    for (int lane = 0; lane < 4; lane++) begin
      data.write32(operand_next[side] + 4 * lane, first[lane]);
      data.write32(operand_next[side] + 16 + 4 * lane, second[lane]);
    end
    operand_next[side] += 32;
  endfunction

  // One multiply on each side: load both quads, multiply, store the quad result
  function void step(int op, bit [31:0] first_a[4], bit [31:0] second_a[4],
                     bit [31:0] first_b[4], bit [31:0] second_b[4]);
    place(SIDE_A, first_a, second_a);
    place(SIDE_B, first_b, second_b);

    // A3 and B3 walk the operands, A2 and B2 the results
    for (int dword = 0; dword < 4; dword++)
      void'(prog.pkt(ld(LS_DW, AM_CST_POST, U_D1, 1, 3, 4 + 2 * dword),
                     ld(LS_DW, AM_CST_POST, U_D2, 1, 3, 4 + 2 * dword)));
    void'(prog.pkt(nop(4)));
    void'(prog.pkt(rr(op, U_M1, 4, 8, 12), rr(op, U_M2, 4, 8, 12)));
    void'(prog.pkt(nop(3)));
    void'(prog.pkt(st(LS_DW, AM_CST_POST, U_D1, 1, 2, 12), st(LS_DW, AM_CST_POST, U_D2, 1, 2, 12)));
    void'(prog.pkt(st(LS_DW, AM_CST_POST, U_D1, 1, 2, 14), st(LS_DW, AM_CST_POST, U_D2, 1, 2, 14)));
    steps++;
    if (prog.here() > HANDLER_ADDR - 'h100 && prog.here() < HANDLER_ADDR) move_past_handler();
  endfunction

  // Continue above the exception handler before the program reaches it
  function void move_past_handler();
    prog.add_b(U_S1, "m_wrap_high");
    void'(prog.endp());
    void'(prog.pkt(nop(5)));
    prog.org(HIGH_ADDR);
    prog.label("m_wrap_high");
  endfunction

  // Walk every ordered pair of a list, lanes per product as the instruction takes them
  function void all_pairs(int op, bit [31:0] values[$], int lanes);
    bit [31:0] first[2][4];
    bit [31:0] second[2][4];
    int filled = 0;
    int total;
    total = values.size() * values.size();
    for (int index = 0; index < total || filled != 0; index++) begin
      int side;
      int lane;
      side = (filled / lanes) % 2;
      lane = filled % lanes;
      first[side][lane]  = values[(index % total) / values.size()];
      second[side][lane] = values[(index % total) % values.size()];
      filled++;
      if (filled == 2 * lanes) begin
        step(op, first[0], second[0], first[1], second[1]);
        filled = 0;
      end
    end
  endfunction

  // FCMPY takes complex pairs: every value as a real and an imaginary part in turn
  function void complex_pairs(bit [31:0] values[$]);
    bit [31:0] first[2][4];
    bit [31:0] second[2][4];
    int count;
    count = values.size();
    for (int index = 0; index < count; index++) begin
      for (int side = 0; side < 2; side++) begin
        first[side]  = '{values[index], values[(index + 1 + side) % count], 0, 0};
        second[side] = '{values[(index + 3 * side + 5) % count], values[(index + 7) % count], 0, 0};
      end
      step(OPC_FCMPY, first[0], second[0], first[1], second[1]);
      for (int side = 0; side < 2; side++) begin
        first[side]  = '{values[(index + 2 + side) % count], values[index], 0, 0};
        second[side] = '{values[index], values[(index + 4 * side + 9) % count], 0, 0};
      end
      step(OPC_FCMPY, first[0], second[0], first[1], second[1]);
    end
  endfunction

  virtual function void build();
    int modes[4] = '{0, 1, 2, 3};
    prologue();
    constant_pair(3, OPERAND_ADDR[SIDE_A], 3, OPERAND_ADDR[SIDE_B]);
    constant_pair(2, OUT_ADDR[SIDE_A], 2, OUT_ADDR[SIDE_B]);

    $display("[%s] 32x32 multiplies", name);
    all_pairs(OPC_MPY32L4, integers, 4);
    all_pairs(OPC_MPY32RH4, integers, 4);
    all_pairs(OPC_MPY32F2, integers, 2);
    all_pairs(OPC_MPY32UF2, integers, 2);

    $display("[%s] 16-bit signed, unsigned and mixed lanes, complex products that wrap", name);
    all_pairs(OPC_MPY4, integers, 2);
    all_pairs(OPC_MPYU4, integers, 2);
    all_pairs(OPC_MPYSU4, integers, 2);
    all_pairs(OPC_CMPY2, integers, 2);

    // Binary32 in each rounding mode, FPCR from B20
    foreach (modes[index]) begin
      constant(U_S2, 20, 32'(modes[index]));
      void'(prog.pkt(mvc_to(U_S2, CTL_FPCR, 20)));
      all_pairs(OPC_FMPY4, floats, 4);
      complex_pairs(floats);
    end
    $display("[%s] %0d steps of two multiplies", name, steps);
    epilogue();
  endfunction
endclass
